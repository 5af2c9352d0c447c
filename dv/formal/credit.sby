# Credit: outstanding (granted - freed) below the limit at every grant, and a refused freed
# count never moves freed. NPORTS = 2, limits changed by an apply at the end of any slot, unbounded
# proof by k-induction (depth 16).
[options]
mode prove
depth 16

[engines]
smtbmc yices

[script]
read_slang chx_pkg.sv chx_credit.sv credit_props.sv --top chx_credit_props
prep -top chx_credit_props

[files]
chx_pkg.sv ../../rtl/pkg/chx_pkg.sv
chx_credit.sv ../../rtl/credit/chx_credit.sv
credit_props.sv
