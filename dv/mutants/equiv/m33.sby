# m33: reset value of the step count in the reciprocal
[options]
mode prove
depth 34

[engines]
smtbmc bitwuzla

[script]
# Flops without a reset start equal in both copies
read_slang {gold}/rtl/csl_pkg.sv {gold}/rtl/loop/csl_loop_pkg.sv {gold}/rtl/loop/csl_loop_recip.sv --top csl_loop_recip
hierarchy -top csl_loop_recip
proc
flatten
setundef -zero -init
rename csl_loop_recip gold
design -stash gold

read_slang {gate}/rtl/csl_pkg.sv {gate}/rtl/loop/csl_loop_pkg.sv {gate}/rtl/loop/csl_loop_recip.sv --top csl_loop_recip
hierarchy -top csl_loop_recip
proc
flatten
setundef -zero -init
rename csl_loop_recip gate
design -stash gate

# Outputs and flops compared
# remaining is left out because its reset value is the mutation. It is read
# only while busy, and a start loads it in both copies. Once busy, any
# difference in it reaches done within 32 steps, so the induction looks 34
# steps back.
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
expose -shared -dff gold/w:* gate/w:* %u w:remaining %d
miter -equiv -flatten gold gate miter

# Common reset in the first cycle
read_verilog -formal {top}
hierarchy -top csl_equiv_top
proc
flatten
expose -input w:u_miter.in_* w:u_miter.in_clk w:u_miter.in_rst_n %u %d
