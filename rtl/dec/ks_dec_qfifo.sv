module ks_dec_qfifo
  import ks_dec_pkg::*;
#(
    parameter int DEPTH = 80,
    localparam int POINTER_W = $clog2(DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_flush,
    input  logic                       i_push,
    input  write_tag_t                 i_push_tag,
    output logic       [POINTER_W-1:0] o_push_pointer,
    input  logic                       i_pop,
    output logic       [POINTER_W-1:0] o_pop_pointer,
    output logic                       o_nonempty,
    output write_tag_t                 o_pop_tag
);

  localparam logic [POINTER_W-1:0] LAST_ENTRY = DEPTH[POINTER_W-1:0] - 1'b1;
  localparam logic [COUNT_W-1:0] FULL = DEPTH[COUNT_W-1:0];

  // An entry may be popped from the cycle after its push. The lane slices keep the entries in
  // RAMs of their own, addressed by registered copies of the pointers below, and their data leaves
  // three cycles after the pop, from the output register of the RAM. The tag leaves one cycle
  // earlier.
  logic                       wr_en_r;
  logic       [POINTER_W-1:0] wr_addr_r;
  write_tag_t                 wr_tag_r;
  logic                       rd_en_r;
  logic       [POINTER_W-1:0] rd_addr_r;
  logic       [POINTER_W-1:0] read_address;
  logic       [POINTER_W-1:0] write_pointer_r;
  logic       [POINTER_W-1:0] read_pointer_r;
  logic       [  COUNT_W-1:0] count_r;

  function automatic logic [POINTER_W-1:0] advance(logic [POINTER_W-1:0] pointer);
    return (pointer == LAST_ENTRY) ? '0 : pointer + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    wr_addr_r <= write_pointer_r;
    wr_tag_r  <= i_push_tag;
    rd_addr_r <= read_pointer_r;
    if (!i_rst_n || i_flush) begin
      wr_en_r <= 1'b0;
      rd_en_r <= 1'b0;
      write_pointer_r <= '0;
      read_pointer_r <= '0;
      count_r <= '0;
    end else begin
      wr_en_r <= i_push;
      rd_en_r <= i_pop;
      if (i_push) write_pointer_r <= advance(write_pointer_r);
      if (i_pop) read_pointer_r <= advance(read_pointer_r);
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
    end
  end

  // The read pointer folds inside the array. The pointers wrap at the depth, so no reachable read
  // changes.
  assign read_address = POINTER_W'(ks_ram_pkg::index_in_range(32'(rd_addr_r), DEPTH, POINTER_W));

  assign o_nonempty = count_r != '0;
  assign o_push_pointer = write_pointer_r;
  assign o_pop_pointer = read_pointer_r;

  ks_ram_1r1w #(
      .WIDTH($bits(write_tag_t)),
      .DEPTH(DEPTH)
  ) u_tags (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en_r),
      .i_wr_addr(wr_addr_r),
      .i_wr_data(wr_tag_r),
      .i_rd_en  (rd_en_r),
      .i_rd_addr(read_address),
      .o_rd_data(o_pop_tag)
  );

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_push |-> count_r < FULL || i_pop);

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_pop |-> o_nonempty);

  a_pointers_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_pointer_r <= LAST_ENTRY && read_pointer_r <= LAST_ENTRY
      && (!rd_en_r || rd_addr_r <= LAST_ENTRY));
`endif

endmodule
