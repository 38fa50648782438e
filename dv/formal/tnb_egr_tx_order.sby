[tasks]
one_failure
repeated_failure

[options]
mode bmc
depth 13
timeout 600

[engines]
abc bmc3

[script]
one_failure: read_slang -DFORMAL -DSYNTHESIS -DTNB_FORMAL_ONE_FAILURE -G SOURCES=6 -G SRC_POSTED=0 -G SRC_READ=1 -G SRC_FORWARDED=3 -G SOURCE_FIFO=6'b001001 -G WINDOW=6'b001011 tnb_pkg.sv tnb_egr_tx.sv tnb_egr_tx_props.sv --top tnb_egr_tx
repeated_failure: read_slang -DFORMAL -DSYNTHESIS -G SOURCES=6 -G SRC_POSTED=0 -G SRC_READ=1 -G SRC_FORWARDED=3 -G SOURCE_FIFO=6'b001001 -G WINDOW=6'b001011 tnb_pkg.sv tnb_egr_tx.sv tnb_egr_tx_props.sv --top tnb_egr_tx
prep -top tnb_egr_tx

[files]
../../rtl/tnb_pkg.sv
../../rtl/tnb_egr_tx.sv
tnb_egr_tx_props.sv
