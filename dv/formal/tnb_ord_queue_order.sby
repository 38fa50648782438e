[tasks]
marks
plain

[options]
mode prove
depth 3
timeout 300

[engines]
smtbmc yices

[script]
marks: read_slang -DFORMAL -DSYNTHESIS -G WIDTH=9 -G DEPTH=4 -G MARKS=1 tnb_pkg.sv tnb_fifo_ptr.sv tnb_ord_queue.sv tnb_track_props.sv tnb_ord_queue_props.sv --top tnb_ord_queue
plain: read_slang -DFORMAL -DSYNTHESIS -G WIDTH=9 -G DEPTH=4 -G MARKS=0 tnb_pkg.sv tnb_fifo_ptr.sv tnb_ord_queue.sv tnb_track_props.sv tnb_ord_queue_props.sv --top tnb_ord_queue
prep -top tnb_ord_queue

[files]
../../rtl/tnb_pkg.sv
../../rtl/tnb_fifo_ptr.sv
../../rtl/tnb_ord_queue.sv
tnb_track_props.sv
tnb_ord_queue_props.sv
