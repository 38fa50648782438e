dv/coverage/tnb_cover_rx.sv
dv/coverage/tnb_cover_top.sv
dv/coverage/tnb_cover_cfg.sv
dv/coverage/tnb_cover_space.sv
dv/coverage/tnb_cover_cplq.sv
dv/coverage/tnb_cover_decode.sv
dv/coverage/tnb_cover_bind.sv
