[options]
mode bmc
depth 24

[engines]
abc bmc3

[script]
read_slang -DFORMAL -DSYNTHESIS tnb_pkg.sv tnb_rx_beats.sv tnb_rx_decode.sv tnb_rx_route.sv tnb_rx_grant.sv tnb_rx_payload.sv tnb_rx_output.sv tnb_rx.sv tnb_rx_grant_props.sv --top tnb_rx
prep -top tnb_rx

[files]
../../rtl/tnb_pkg.sv
../../rtl/tnb_rx_beats.sv
../../rtl/tnb_rx_decode.sv
../../rtl/tnb_rx_route.sv
../../rtl/tnb_rx_grant.sv
../../rtl/tnb_rx_payload.sv
../../rtl/tnb_rx_output.sv
../../rtl/tnb_rx.sv
tnb_rx_grant_props.sv
