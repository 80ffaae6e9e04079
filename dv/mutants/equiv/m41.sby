# m41: reset value of partial_digit in the acquisition multiplier
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
# Flops without a reset start equal in both copies
read_slang {gold}/rtl/csl_pkg.sv {gold}/rtl/acq/csl_acq_pkg.sv {gold}/rtl/acq/csl_acq_mul.sv --top csl_acq_mul
hierarchy -top csl_acq_mul
proc
flatten
setundef -zero -init
rename csl_acq_mul gold
design -stash gold

read_slang {gate}/rtl/csl_pkg.sv {gate}/rtl/acq/csl_acq_pkg.sv {gate}/rtl/acq/csl_acq_mul.sv --top csl_acq_mul
hierarchy -top csl_acq_mul
proc
flatten
setundef -zero -init
rename csl_acq_mul gate
design -stash gate

# Outputs and flops compared
# partial_digit is left out because its reset value is the mutation. It is
# loaded from issue_digit in every cycle and read only with partial_valid,
# so the induction needs two steps to see the copies agree again.
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
expose -shared -dff gold/w:* gate/w:* %u w:partial_digit %d
miter -equiv -flatten gold gate miter

# Common reset in the first cycle
read_verilog -formal {top}
hierarchy -top csl_equiv_top
proc
flatten
expose -input w:u_miter.in_* w:u_miter.in_clk w:u_miter.in_rst_n %u %d
