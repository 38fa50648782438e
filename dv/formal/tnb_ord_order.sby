[options]
mode bmc
depth 8
timeout 400

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS tnb_pkg.sv tnb_fifo_ptr.sv tnb_fifo.sv tnb_ram_1r1w.sv tnb_ord_queue.sv tnb_ord.sv tnb_ord_props.sv tnb_ord_formal.sv --top tnb_ord_formal
prep -top tnb_ord_formal
flatten
opt_clean

[files]
../../rtl/tnb_pkg.sv
../../rtl/tnb_fifo_ptr.sv
../../rtl/tnb_fifo.sv
../../rtl/tnb_ram_1r1w.sv
../../rtl/tnb_ord_queue.sv
../../rtl/tnb_ord.sv
tnb_ord_props.sv
tnb_ord_formal.sv
