dv/formal/tnb_track_props.sv
dv/formal/tnb_fifo_props.sv
dv/formal/tnb_ord_queue_props.sv
dv/formal/tnb_ord_props.sv
dv/formal/tnb_cont_props.sv
dv/formal/tnb_npt_tags_props.sv
dv/formal/tnb_egr_credit_props.sv
dv/formal/tnb_egr_tx_props.sv
dv/formal/tnb_rx_beats_props.sv
dv/formal/tnb_rx_props.sv
dv/formal/tnb_rx_stamp_props.sv
dv/formal/tnb_egr_need_props.sv
dv/formal/tnb_rx_grant_props.sv
