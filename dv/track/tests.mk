TESTS += track

track_TOP := tb_track
track_SEEDS := 1 2 3
track_TIMEOUT := 300
