module ks_tag_table
  import ks_pkg::*;
#(
    parameter  int NUM_TAGS    = 128,
    localparam int COUNT_WIDTH = $clog2(NUM_TAGS + 1)
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  tag_t                       i_lookup_tag,
    output logic                       o_lookup_busy,
    input  logic                       i_acquire_valid,
    input  tag_t                       i_acquire_tag,
    input  code_id_t                   i_acquire_code,
    input  version_t                   i_acquire_version,
    input  logic                       i_release_valid,
    input  tag_t                       i_release_tag,
    output code_id_t                   o_release_code,
    output version_t                   o_release_version,
    output logic     [COUNT_WIDTH-1:0] o_busy_count
);

  localparam int INDEX_WIDTH = $clog2(NUM_TAGS);

  typedef logic [INDEX_WIDTH-1:0] index_t;

  logic     [   NUM_TAGS-1:0] busy_r;
  logic     [   NUM_TAGS-1:0] busy_nxt;
  code_id_t                   code_r         [NUM_TAGS];
  version_t                   version_r      [NUM_TAGS];
  logic     [COUNT_WIDTH-1:0] busy_count_r;
  logic     [COUNT_WIDTH-1:0] busy_count_nxt;
  index_t                     lookup_index;
  index_t                     acquire_index;
  index_t                     release_index;

  // tags at or above NUM_TAGS are refused before the table is asked
  if (INDEX_WIDTH < TAG_W) begin : g_narrow
    logic [TAG_W-INDEX_WIDTH-1:0] lookup_high_unused;
    assign lookup_high_unused = i_lookup_tag[TAG_W-1:INDEX_WIDTH];
  end

  assign lookup_index = index_t'(i_lookup_tag);
  assign acquire_index = index_t'(i_acquire_tag);
  assign release_index = index_t'(i_release_tag);

  assign o_lookup_busy = busy_r[lookup_index];
  assign o_release_code = code_r[release_index];
  assign o_release_version = version_r[release_index];
  assign o_busy_count = busy_count_r;

  always_comb begin
    busy_nxt = busy_r;
    if (i_release_valid) busy_nxt[release_index] = 1'b0;
    if (i_acquire_valid) busy_nxt[acquire_index] = 1'b1;
  end

  always_comb begin
    busy_count_nxt = busy_count_r;
    if (i_acquire_valid && !i_release_valid) busy_count_nxt = busy_count_r + 1'b1;
    else if (!i_acquire_valid && i_release_valid) busy_count_nxt = busy_count_r - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r       <= '0;
      busy_count_r <= '0;
    end else begin
      busy_r       <= busy_nxt;
      busy_count_r <= busy_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_acquire_valid) begin
      code_r[acquire_index]    <= i_acquire_code;
      version_r[acquire_index] <= i_acquire_version;
    end
  end

`ifndef SYNTHESIS
  a_acquire_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acquire_valid |-> int'(i_acquire_tag) < NUM_TAGS);
  a_acquire_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acquire_valid |-> !busy_r[acquire_index]);
  a_release_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_valid |-> int'(i_release_tag) < NUM_TAGS);
  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_valid |-> busy_r[release_index]);
  a_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(busy_count_r) == $countones(
      busy_r
  ));
`endif

endmodule
