set top $::env(GFBC_TOP)
set files $::env(GFBC_FILES)

# macros stay black boxes, as in synthesis
foreach macro [lsort [glob rtl/common/macros/RM_IHPSG13_*.sv]] {
  yosys read_verilog -sv -lib -DSYNTHESIS $macro
}

# design without assertions
yosys read_slang -D SYNTHESIS --top $top -f $files
yosys hierarchy -check -top $top

# latches
# read_slang turns an always_comb that misses an assignment into a feedback
# loop instead of a latch, so check -assert below reports that case
yosys proc
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# initial values, which the flow drops without a warning
yosys select -assert-none a:init

# loops, undriven and multiply driven nets
yosys flatten
yosys opt_clean
yosys check -assert

yosys stat
