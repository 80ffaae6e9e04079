# m07: count_next of the FIFO at the test depth and at the depths in use
[tasks]
depth16
depth96
depth192

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
# The count logic never reads the data, so 8 bits stand in for the wide queues.
# Flops without a reset start equal in both copies.
depth16: read_slang {gold}/rtl/csl_pkg.sv {gold}/rtl/common/csl_ram_pkg.sv {gold}/rtl/common/csl_rf_1r1w_mask.sv {gold}/rtl/common/csl_rf_1r1w.sv {gold}/rtl/common/csl_fifo.sv --top csl_fifo -G DEPTH=16 -G WIDTH=32
depth96: read_slang {gold}/rtl/csl_pkg.sv {gold}/rtl/common/csl_ram_pkg.sv {gold}/rtl/common/csl_rf_1r1w_mask.sv {gold}/rtl/common/csl_rf_1r1w.sv {gold}/rtl/common/csl_fifo.sv --top csl_fifo -G DEPTH=96 -G WIDTH=8
depth192: read_slang {gold}/rtl/csl_pkg.sv {gold}/rtl/common/csl_ram_pkg.sv {gold}/rtl/common/csl_rf_1r1w_mask.sv {gold}/rtl/common/csl_rf_1r1w.sv {gold}/rtl/common/csl_fifo.sv --top csl_fifo -G DEPTH=192 -G WIDTH=8
hierarchy -top csl_fifo
proc
flatten
memory_map
opt_clean
setundef -zero -init
rename csl_fifo gold
design -stash gold

depth16: read_slang {gate}/rtl/csl_pkg.sv {gate}/rtl/common/csl_ram_pkg.sv {gate}/rtl/common/csl_rf_1r1w_mask.sv {gate}/rtl/common/csl_rf_1r1w.sv {gate}/rtl/common/csl_fifo.sv --top csl_fifo -G DEPTH=16 -G WIDTH=32
depth96: read_slang {gate}/rtl/csl_pkg.sv {gate}/rtl/common/csl_ram_pkg.sv {gate}/rtl/common/csl_rf_1r1w_mask.sv {gate}/rtl/common/csl_rf_1r1w.sv {gate}/rtl/common/csl_fifo.sv --top csl_fifo -G DEPTH=96 -G WIDTH=8
depth192: read_slang {gate}/rtl/csl_pkg.sv {gate}/rtl/common/csl_ram_pkg.sv {gate}/rtl/common/csl_rf_1r1w_mask.sv {gate}/rtl/common/csl_rf_1r1w.sv {gate}/rtl/common/csl_fifo.sv --top csl_fifo -G DEPTH=192 -G WIDTH=8
hierarchy -top csl_fifo
proc
flatten
memory_map
opt_clean
setundef -zero -init
rename csl_fifo gate
design -stash gate

# Outputs and flops compared
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
expose -shared -dff gold/w:* gate/w:* %u
miter -equiv -flatten gold gate miter

# Common reset in the first cycle
read_verilog -formal {top}
hierarchy -top csl_equiv_top
proc
flatten
expose -input w:u_miter.in_* w:u_miter.in_clk w:u_miter.in_rst_n %u %d
