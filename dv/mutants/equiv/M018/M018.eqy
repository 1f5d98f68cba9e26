# Both sides are flattened and simulated through one reset cycle, and the state that reset
# leaves becomes their initial state. Registers are matched by name, apart from the three that
# the mutant taints in the first cycles after a reset and the four that keep a completion write
# from being issued in those cycles (CQ_ENABLE, the write holding registers of the AXI4-Lite
# slave and its request to the register slave of region 0x0). These stay inside the partitions
# with their reset values, and abc pdr proves every partition for all input sequences.
[gold]
read_slang -DSYNTHESIS -f rtl/common/common.f rtl/front/ks_front_pkg.sv rtl/front/ks_tag_table.sv rtl/front/ks_front_csr.sv rtl/front/ks_front_fetch.sv rtl/front/ks_front_check.sv rtl/front/ks_front_post.sv rtl/front/ks_front_end.sv --top ks_front_end
prep -top ks_front_end
flatten
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w ks_front_end

[gate]
read_slang -DSYNTHESIS -f rtl/common/common.f rtl/front/ks_front_pkg.sv rtl/front/ks_tag_table.sv rtl/front/ks_front_csr.sv rtl/front/ks_front_fetch.sv rtl/front/ks_front_check.sv build/equiv/M018/rtl/front/ks_front_post.sv rtl/front/ks_front_end.sv --top ks_front_end
prep -top ks_front_end
flatten
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w ks_front_end

[match ks_front_end]
gold-nomatch posting.base_high_next_r
gold-nomatch posting.post_addr_r
gold-nomatch posting.retry_addr_r
gold-nomatch cq_enable_r
gold-nomatch csr.aw_valid_r
gold-nomatch csr.w_valid_r
gold-nomatch csr.req_valid_r
# ports, registers and memories
final-gold-match i_*
final-gold-match o_*
final-gold-match *_r
final-gold-match *.entries
final-gold-match *.memory
final-gold-match *.stage
final-gold-match *rdata_out
# every other net stays inside the partitions
gold-nomatch *

[strategy pdr]
use sby
engine abc pdr
