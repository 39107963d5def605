yosys -import

set top $::env(DESIGN_NAME)
set out $::env(RSF_STAT_DIR)

read_rtlil $::env(RSF_RTLIL)
hierarchy -check -top $top

# WORD LEVEL
# Only the fast optimizations run here, because the full coarse pass of the flow takes tens of
# minutes on the large units. opt_merge is needed, since without it identical selects and adders
# in unrolled loops are counted once per iteration.
yosys proc
opt -fast
opt_clean
tee -q -o $out/coarse_stat.txt stat -width
select -module $top
write_rtlil -selected $out/coarse_top.il
select -clear

# GATES OF THE TOP MODULE
# Only the top module is mapped, which is the piece that goes to ABC as one network. Each gate
# keeps the source line of the word-level cell it came from.
techmap $top
opt_expr $top
opt_clean $top
tee -q -o $out/gate_stat.txt stat $top
select -module $top
write_rtlil -selected $out/gate_top.il
