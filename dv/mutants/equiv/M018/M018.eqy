# Both sides are flattened and simulated through one reset cycle, and the state that reset
# leaves becomes their initial state. Every register is matched by name except
# base_high_next_r, which the mutant changes, and the three registers that decide whether a
# completion write can be issued in the cycle after a reset (reject_valid_r, the stage count of
# the completion queue and the count of the retry queue). Those stay inside the partitions
# with their reset values, and abc pdr proves each partition for every input sequence.
[gold]
read_slang -DSYNTHESIS -f rtl/common/common.f rtl/front/ks_front_pkg.sv rtl/front/ks_front_post.sv --top ks_front_post
prep -top ks_front_post
flatten
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w ks_front_post

[gate]
read_slang -DSYNTHESIS -f rtl/common/common.f rtl/front/ks_front_pkg.sv build/equiv/M018/rtl/front/ks_front_post.sv --top ks_front_post
prep -top ks_front_post
flatten
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w ks_front_post

[match ks_front_post]
# ports and the registers that are matched
final-gold-match i_*
final-gold-match o_*
final-gold-match reject_r
final-gold-match code_release_code_r
final-gold-match code_release_valid_r
final-gold-match code_release_version_r
final-gold-match aw_slice.out_data_r
final-gold-match aw_slice.out_valid_r
final-gold-match aw_slice.skid_data_r
final-gold-match aw_slice.skid_valid_r
final-gold-match w_slice.out_data_r
final-gold-match w_slice.out_valid_r
final-gold-match w_slice.skid_data_r
final-gold-match w_slice.skid_valid_r
final-gold-match tail_r
final-gold-match phase_r
final-gold-match halted_r
final-gold-match ahead_r
final-gold-match queue.count_r
final-gold-match queue.push_ready_r
final-gold-match queue.g_ram.rd_addr_r
final-gold-match queue.g_ram.wr_addr_r
final-gold-match queue.g_ram.stored_r
final-gold-match queue.g_ram.read_pending_r
final-gold-match queue.g_ram.stage_wr_r
final-gold-match queue.g_ram.stage_rd_r
final-gold-match queue.g_ram.stage
final-gold-match *memory
final-gold-match *rdata_out
final-gold-match *rd_row_r
final-gold-match sent.count_r
final-gold-match sent.push_ready_r
final-gold-match sent.g_flops.wr_ptr_r
final-gold-match sent.g_flops.rd_ptr_r
final-gold-match sent.g_flops.entries
final-gold-match retries.push_ready_r
final-gold-match retries.g_flops.wr_ptr_r
final-gold-match retries.g_flops.rd_ptr_r
final-gold-match retries.g_flops.entries
# every other net stays inside the partitions
gold-nomatch *

[strategy pdr]
use sby
engine abc pdr
