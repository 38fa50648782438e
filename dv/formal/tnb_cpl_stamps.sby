[options]
mode bmc
depth 18
timeout 900

[engines]
abc bmc3

[script]
read_slang -DFORMAL -DSYNTHESIS -DTNB_FORMAL_SIBLINGS -DTNB_FORMAL_OPEN_FREE -G TAGS=4 -G TAG_W=2 -G SHORT_TAGS=2 tnb_pkg.sv tnb_fifo_ptr.sv tnb_fifo.sv tnb_ram_1p.sv tnb_npt_wheel.sv tnb_npt_reads.sv tnb_npt_tags.sv tnb_npt_buf.sv tnb_rx_beats.sv tnb_rx_decode.sv tnb_rx_route.sv tnb_rx_grant.sv tnb_rx_payload.sv tnb_rx_output.sv tnb_rx.sv tnb_npt_tags_props.sv tnb_stamp_formal.sv --top tnb_stamp_formal
prep -top tnb_stamp_formal

[files]
../../rtl/tnb_pkg.sv
../../rtl/tnb_fifo_ptr.sv
../../rtl/tnb_fifo.sv
../../rtl/tnb_ram_1p.sv
../../rtl/tnb_npt_wheel.sv
../../rtl/tnb_npt_reads.sv
../../rtl/tnb_npt_tags.sv
../../rtl/tnb_npt_buf.sv
../../rtl/tnb_rx_beats.sv
../../rtl/tnb_rx_decode.sv
../../rtl/tnb_rx_route.sv
../../rtl/tnb_rx_grant.sv
../../rtl/tnb_rx_payload.sv
../../rtl/tnb_rx_output.sv
../../rtl/tnb_rx.sv
tnb_npt_tags_props.sv
tnb_stamp_formal.sv
