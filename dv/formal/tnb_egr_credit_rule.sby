[options]
mode prove
depth 4
timeout 1200

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS tnb_pkg.sv tnb_egr_credit.sv tnb_egr_credit_props.sv tnb_egr_credit_formal.sv --top tnb_egr_credit_formal
prep -top tnb_egr_credit_formal
flatten
opt_clean

[files]
../../rtl/tnb_pkg.sv
../../rtl/tnb_egr_credit.sv
tnb_egr_credit_props.sv
tnb_egr_credit_formal.sv
