module ks_fifo #(
    parameter  int WIDTH       = 32,
    parameter  int DEPTH       = 4,
    parameter  bit USE_RAM     = !ks_ram_pkg::use_flops(WIDTH, DEPTH),
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_push_valid,
    output logic                   o_push_ready,
    input  logic [      WIDTH-1:0] i_push_data,
    output logic                   o_pop_valid,
    input  logic                   i_pop_ready,
    output logic [      WIDTH-1:0] o_pop_data,
    output logic [COUNT_WIDTH-1:0] o_count,
    output logic                   o_full,
    output logic                   o_empty
);

  logic                   push_fire;
  logic                   pop_fire;
  logic                   pop_valid_r;
  logic                   pop_valid_nxt;
  logic [COUNT_WIDTH-1:0] count_r;
  logic [COUNT_WIDTH-1:0] count_nxt;
  logic                   push_ready_r;

  // A depth that leaves pointer values unused folds them inside the array, so that a pointer past
  // the end, which only an arbitrary start state holds, reads and writes a real entry. The pointers
  // wrap at the depth, so no reachable access changes, and a depth that fills its pointer keeps
  // the plain index.
  localparam int INDEX_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam bit FOLD = DEPTH < 2 ** INDEX_WIDTH;

  function automatic logic [INDEX_WIDTH-1:0] in_range(logic [INDEX_WIDTH-1:0] index);
    if (!FOLD) return index;
    return INDEX_WIDTH'(ks_ram_pkg::index_in_range(32'(index), DEPTH, INDEX_WIDTH));
  endfunction

  // Reset gates only the outputs. The fires leave it out, as reset clears the count and pointers
  // they move, which keeps i_rst_n off that logic.
  assign o_push_ready = push_ready_r && i_rst_n;
  assign o_pop_valid  = pop_valid_r && i_rst_n;
  assign push_fire    = i_push_valid && push_ready_r;
  assign pop_fire     = pop_valid_r && i_pop_ready;

  // occupancy
  always_comb begin
    count_nxt = count_r;
    if (push_fire && !pop_fire) count_nxt = count_r + 1'b1;
    else if (!push_fire && pop_fire) count_nxt = count_r - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r      <= '0;
      push_ready_r <= 1'b1;
      pop_valid_r  <= 1'b0;
    end else begin
      count_r      <= count_nxt;
      push_ready_r <= count_nxt != COUNT_WIDTH'(DEPTH);
      pop_valid_r  <= pop_valid_nxt;
    end
  end

  if (!USE_RAM) begin : g_flops
    localparam int PTR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;

    logic [    WIDTH-1:0] entries  [DEPTH];
    logic [PTR_WIDTH-1:0] wr_ptr_r;
    logic [PTR_WIDTH-1:0] rd_ptr_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_ptr_r <= '0;
        rd_ptr_r <= '0;
      end else begin
        if (push_fire) wr_ptr_r <= (wr_ptr_r == PTR_WIDTH'(DEPTH - 1)) ? '0 : wr_ptr_r + 1'b1;
        if (pop_fire) rd_ptr_r <= (rd_ptr_r == PTR_WIDTH'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (push_fire) entries[in_range(wr_ptr_r)] <= i_push_data;
    end

    assign pop_valid_nxt = count_nxt != '0;
    assign o_pop_data    = entries[in_range(rd_ptr_r)];

`ifndef SYNTHESIS
    a_pop_valid_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_valid_r == (count_r != '0));
`endif

  end else begin : g_ram
    // The RAM answers a cycle after the read, so up to three words are read ahead into a small
    // output stage. Counting the read in flight against the stage keeps i_pop_ready off the RAM
    // inputs and still gives one pop a cycle.
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
    localparam int STAGE_DEPTH = 3;

    logic [ ADDR_WIDTH-1:0] wr_addr_r;
    logic [ ADDR_WIDTH-1:0] rd_addr_r;
    logic [COUNT_WIDTH-1:0] stored_r;
    logic                   read_issue;
    logic                   read_pending_r;
    logic [      WIDTH-1:0] ram_rd_data;
    logic [      WIDTH-1:0] stage          [STAGE_DEPTH];
    logic [            1:0] stage_wr_r;
    logic [            1:0] stage_rd_r;
    logic [            1:0] stage_count_r;

    assign read_issue = stored_r != '0 &&
        {1'b0, stage_count_r} + 3'(read_pending_r) < 3'(STAGE_DEPTH);

    ks_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) ram (
        .i_clk    (i_clk),
        .i_wr_en  (push_fire),
        .i_wr_addr(in_range(wr_addr_r)),
        .i_wr_data(i_push_data),
        .i_rd_en  (read_issue),
        .i_rd_addr(in_range(rd_addr_r)),
        .o_rd_data(ram_rd_data)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_addr_r      <= '0;
        rd_addr_r      <= '0;
        stored_r       <= '0;
        read_pending_r <= 1'b0;
        stage_wr_r     <= '0;
        stage_rd_r     <= '0;
        stage_count_r  <= '0;
      end else begin
        if (push_fire) wr_addr_r <= (wr_addr_r == ADDR_WIDTH'(DEPTH - 1)) ? '0 : wr_addr_r + 1'b1;
        if (read_issue) rd_addr_r <= (rd_addr_r == ADDR_WIDTH'(DEPTH - 1)) ? '0 : rd_addr_r + 1'b1;
        stored_r       <= stored_r + COUNT_WIDTH'(push_fire) - COUNT_WIDTH'(read_issue);
        read_pending_r <= read_issue;
        if (read_pending_r)
          stage_wr_r <= (stage_wr_r == 2'(STAGE_DEPTH - 1)) ? '0 : stage_wr_r + 1'b1;
        if (pop_fire) stage_rd_r <= (stage_rd_r == 2'(STAGE_DEPTH - 1)) ? '0 : stage_rd_r + 1'b1;
        stage_count_r <= stage_count_r + 2'(read_pending_r) - 2'(pop_fire);
      end
    end

    always_ff @(posedge i_clk) begin
      if (read_pending_r) stage[stage_wr_r] <= ram_rd_data;
    end

    assign pop_valid_nxt = {1'b0, stage_count_r} + 3'(read_pending_r) != 3'(pop_fire);

    always_comb begin
      case (stage_rd_r)
        2'd1: o_pop_data = stage[1];
        2'd2: o_pop_data = stage[2];
        default: o_pop_data = stage[0];
      endcase
    end

`ifndef SYNTHESIS
    a_stage_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        read_pending_r |-> stage_count_r < 2'(STAGE_DEPTH) || pop_fire);
    a_pop_valid_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_valid_r == (stage_count_r != '0));
    a_occupancy_sum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count_r == stored_r + COUNT_WIDTH'(read_pending_r) + COUNT_WIDTH'(stage_count_r));
`endif
  end

  assign o_count = count_r;
  assign o_full  = count_r == COUNT_WIDTH'(DEPTH);
  assign o_empty = count_r == '0;

`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_WIDTH'(DEPTH));
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_fire |-> !o_full);
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_fire |-> !o_empty);
  a_pop_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pop_valid && !i_pop_ready |=> o_pop_valid && $stable(
      o_pop_data
  ));
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_push_ready && !o_pop_valid);
`endif

endmodule
