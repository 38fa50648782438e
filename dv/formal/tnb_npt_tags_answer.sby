[options]
mode bmc
depth 10
timeout 600

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DTNB_FORMAL_SIBLINGS -DSYNTHESIS tnb_pkg.sv tnb_fifo_ptr.sv tnb_fifo.sv tnb_npt_wheel.sv tnb_npt_reads.sv tnb_npt_tags.sv tnb_npt_tags_props.sv --top tnb_npt_tags
prep -top tnb_npt_tags

[files]
../../rtl/tnb_pkg.sv
../../rtl/tnb_fifo_ptr.sv
../../rtl/tnb_fifo.sv
../../rtl/tnb_npt_wheel.sv
../../rtl/tnb_npt_reads.sv
../../rtl/tnb_npt_tags.sv
tnb_npt_tags_props.sv
