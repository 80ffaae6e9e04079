# m19: reset value of the response error flag in the host registers
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
# Flops without a reset start equal in both copies
read_slang {gold}/rtl/csl_pkg.sv {gold}/rtl/host/csl_host_global.sv {gold}/rtl/host/csl_host_stage.sv {gold}/rtl/host/csl_host_chan.sv {gold}/rtl/host/csl_host_ring_regs.sv {gold}/rtl/host/csl_host_win.sv {gold}/rtl/host/csl_host_regs.sv --top csl_host_regs
hierarchy -top csl_host_regs
proc
flatten
setundef -zero -init
rename csl_host_regs gold
design -stash gold

read_slang {gate}/rtl/csl_pkg.sv {gate}/rtl/host/csl_host_global.sv {gate}/rtl/host/csl_host_stage.sv {gate}/rtl/host/csl_host_chan.sv {gate}/rtl/host/csl_host_ring_regs.sv {gate}/rtl/host/csl_host_win.sv {gate}/rtl/host/csl_host_regs.sv --top csl_host_regs
hierarchy -top csl_host_regs
proc
flatten
setundef -zero -init
rename csl_host_regs gate
design -stash gate

# Outputs and flops compared
# error is left out because its reset value is the mutation. Its output is
# compared through the view in views.tsv instead.
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
expose -shared -dff gold/w:* gate/w:* %u w:error %d
miter -equiv -flatten gold gate miter

# Common reset in the first cycle
read_verilog -formal {top}
hierarchy -top csl_equiv_top
proc
flatten
expose -input w:u_miter.in_* w:u_miter.in_clk w:u_miter.in_rst_n %u %d
