[options]
mode prove
depth 8
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS -DTNB_FORMAL_SIBLINGS -DTNB_FORMAL_OWNERSHIP -G TAGS=4 -G TAG_W=2 -G SHORT_TAGS=2 tnb_pkg.sv tnb_fifo_ptr.sv tnb_fifo.sv tnb_npt_wheel.sv tnb_npt_reads.sv tnb_npt_tags.sv tnb_npt_tags_props.sv --top tnb_npt_tags
prep -top tnb_npt_tags

[files]
../../rtl/tnb_pkg.sv
../../rtl/tnb_fifo_ptr.sv
../../rtl/tnb_fifo.sv
../../rtl/tnb_npt_wheel.sv
../../rtl/tnb_npt_reads.sv
../../rtl/tnb_npt_tags.sv
tnb_npt_tags_props.sv
