[tasks]
depth4
depth3

[options]
mode prove

[engines]
abc pdr

[script]
depth4: read_slang -DFORMAL -DSYNTHESIS -G DEPTH=4 -G WIDTH=8 tnb_fifo_ptr.sv tnb_fifo.sv tnb_track_props.sv tnb_fifo_props.sv --top tnb_fifo
depth3: read_slang -DFORMAL -DSYNTHESIS -G DEPTH=3 -G WIDTH=8 tnb_fifo_ptr.sv tnb_fifo.sv tnb_track_props.sv tnb_fifo_props.sv --top tnb_fifo
prep -top tnb_fifo

[files]
../../rtl/tnb_fifo_ptr.sv
../../rtl/tnb_fifo.sv
tnb_track_props.sv
tnb_fifo_props.sv
