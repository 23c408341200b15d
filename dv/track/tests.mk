TESTS += track

track_TOP := tb_track
track_SEEDS := 1 2 3
track_TIMEOUT := 300
# the seeds run five times longer at -O0
track_OPT :=
