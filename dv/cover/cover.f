dv/cover/ytd_cover_scheduler.sv
dv/cover/ytd_cover_top.sv
dv/cover/ytd_cover_bind.sv
