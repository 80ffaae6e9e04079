# m08: reset value of count_step_high in the timebase
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
# Flops without a reset start equal in both copies
read_slang {gold}/rtl/csl_pkg.sv {gold}/rtl/front/csl_timebase.sv --top csl_timebase
hierarchy -top csl_timebase
proc
flatten
setundef -zero -init
rename csl_timebase gold
design -stash gold

read_slang {gate}/rtl/csl_pkg.sv {gate}/rtl/front/csl_timebase.sv --top csl_timebase
hierarchy -top csl_timebase
proc
flatten
setundef -zero -init
rename csl_timebase gate
design -stash gate

# Outputs and flops compared
# count_step_high is left out because its reset value is the mutation. The
# induction needs two steps to see it follow count_step_low.
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
expose -shared -dff gold/w:* gate/w:* %u w:count_step_high %d
miter -equiv -flatten gold gate miter

# Common reset in the first cycle
read_verilog -formal {top}
hierarchy -top csl_equiv_top
proc
flatten
expose -input w:u_miter.in_* w:u_miter.in_clk w:u_miter.in_rst_n %u %d
