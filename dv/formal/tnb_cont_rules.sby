[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -DSYNTHESIS tnb_pkg.sv tnb_cont.sv tnb_cont_props.sv --top tnb_cont
prep -top tnb_cont

[files]
../../rtl/tnb_pkg.sv
../../rtl/tnb_cont.sv
tnb_cont_props.sv
