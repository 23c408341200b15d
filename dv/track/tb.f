-f rtl/ugr_track.f
-f rtl/ugr_track_chk.f
-f dv/macros/macros.f
dv/track/tb_track.sv
