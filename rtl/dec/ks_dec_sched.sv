module ks_dec_sched
  import ks_pkg::*;
  import ks_dec_pkg::*;
#(
    parameter int QUEUE_DEPTH = 8
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_write_valid,
    input  logic                    i_write_buffer,
    input  edge_addr_t              i_write_address,
    input  sched_entry_t            i_write_entry,
    input  logic                    i_clear_valid,
    input  logic                    i_clear_buffer,
    input  logic                    i_start,
    input  logic                    i_buffer,
    input  logic         [CIRC_W:0] i_count,
    input  logic                    i_run,
    input  logic                    i_pop,
    output logic                    o_head_valid,
    output sched_entry_t            o_head_entry,
    output edge_addr_t              o_head_address,
    output logic                    o_head_wrap,
    output degree_t                 o_head_degree,
    output column_t                 o_stay_column,
    output column_t                 o_next_column
);

  localparam int RAM_DEPTH = 2 * CIRC_MAX;
  localparam int RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int LATENCY = 3;
  localparam logic [QUEUE_W:0] QUEUE_FULL = QUEUE_DEPTH[QUEUE_W:0];

  typedef struct packed {
    sched_entry_t entry;
    edge_addr_t   address;
    logic         wrap;
  } queued_t;

  function automatic logic [RAM_ADDR_W-1:0] ram_address(logic buffer, edge_addr_t address);
    return RAM_ADDR_W'(address) + (buffer ? RAM_ADDR_W'(CIRC_MAX) : '0);
  endfunction

  // copy writes
  logic                          wr_en_r;
  logic         [RAM_ADDR_W-1:0] wr_addr_r;
  sched_entry_t                  wr_data_r;

  always_ff @(posedge i_clk) begin
    wr_addr_r <= ram_address(i_write_buffer, i_write_address);
    wr_data_r <= i_write_entry;
    if (!i_rst_n) wr_en_r <= 1'b0;
    else wr_en_r <= i_write_valid;
  end

  // layer degrees, counted per block row as the copy is written
  degree_t degree_r[2][MB_MAX];

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < 2; b++) begin
      for (int r = 0; r < MB_MAX; r++) begin
        if (!i_rst_n || (i_clear_valid && i_clear_buffer == (b != 0))) begin
          degree_r[b][r] <= '0;
        end else if (i_write_valid && i_write_buffer == (b != 0) && i_write_entry.row == row_t'(r)) begin
          degree_r[b][r] <= degree_r[b][r] + 1'b1;
        end
      end
    end
  end

  // prefetch reads
  logic                          rd_en_r;
  logic         [RAM_ADDR_W-1:0] rd_addr_r;
  sched_entry_t                  rd_data;
  edge_addr_t                    read_pointer_r;
  logic         [   LATENCY-1:0] flight_valid_r;
  edge_addr_t                    flight_address_r[LATENCY];
  logic         [     QUEUE_W:0] queue_count_r;
  logic         [     QUEUE_W:0] flight_count;
  logic                          fetch;
  logic                          arrive;
  edge_addr_t                    arrive_address;
  logic                          pop;

  assign pop = i_pop && o_head_valid;
  always_comb begin
    flight_count = '0;
    for (int i = 0; i < LATENCY; i++) flight_count += (QUEUE_W + 1)'(flight_valid_r[i]);
  end

  assign fetch = i_run && (queue_count_r + flight_count < QUEUE_FULL);
  assign arrive = flight_valid_r[LATENCY-1];
  assign arrive_address = flight_address_r[LATENCY-1];

  always_ff @(posedge i_clk) begin
    rd_addr_r <= ram_address(i_buffer, read_pointer_r);
    flight_address_r[0] <= read_pointer_r;
    for (int i = 1; i < LATENCY; i++) flight_address_r[i] <= flight_address_r[i-1];
    if (!i_rst_n || i_start) begin
      rd_en_r <= 1'b0;
      flight_valid_r <= '0;
      read_pointer_r <= '0;
    end else begin
      rd_en_r <= fetch;
      flight_valid_r <= {flight_valid_r[LATENCY-2:0], fetch};
      if (fetch) begin
        read_pointer_r <= (CIRC_W + 1)'(read_pointer_r) + 1'b1 == i_count ? '0 : read_pointer_r + 1'b1;
      end
    end
  end

  ks_ram_1r1w #(
      .WIDTH  ($bits(sched_entry_t)),
      .DEPTH  (RAM_DEPTH),
      .OUT_REG(1'b1)
  ) u_copies (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en_r),
      .i_wr_addr(wr_addr_r),
      .i_wr_data(wr_data_r),
      .i_rd_en  (rd_en_r),
      .i_rd_addr(rd_addr_r),
      .o_rd_data(rd_data)
  );

  // entries waiting for issue
  queued_t               queue_r  [QUEUE_DEPTH];
  logic    [QUEUE_W-1:0] head_r;
  logic    [QUEUE_W-1:0] tail_r;
  queued_t               arriving;

  assign arriving = '{
          entry: rd_data,
          address: arrive_address,
          wrap: (CIRC_W + 1)'(arrive_address) + 1'b1 == i_count
      };

  always_ff @(posedge i_clk) begin
    if (arrive) queue_r[tail_r] <= arriving;
    if (!i_rst_n || i_start) begin
      head_r <= '0;
      tail_r <= '0;
      queue_count_r <= '0;
    end else begin
      if (arrive) tail_r <= tail_r + 1'b1;
      if (pop) head_r <= head_r + 1'b1;
      queue_count_r <= queue_count_r + (QUEUE_W + 1)'(arrive) - (QUEUE_W + 1)'(pop);
    end
  end

  // The head entry is kept in a register of its own, so the issue decision starts from a flop
  // and not from the queue multiplexer. Both candidates for the next head are formed ahead, so
  // the pop only selects between them.
  queued_t               head_entry_r;
  queued_t               head_stay;
  queued_t               head_next;
  logic    [QUEUE_W-1:0] head_after;

  assign head_after = head_r + 1'b1;
  assign head_stay  = arrive && tail_r == head_r ? arriving : queue_r[head_r];
  assign head_next  = arrive && tail_r == head_after ? arriving : queue_r[head_after];

  always_ff @(posedge i_clk) head_entry_r <= pop ? head_next : head_stay;

  assign o_head_valid   = queue_count_r != '0;
  assign o_head_entry   = head_entry_r.entry;
  assign o_head_address = head_entry_r.address;
  assign o_head_wrap    = head_entry_r.wrap;
  assign o_head_degree  = degree_r[i_buffer][head_entry_r.entry.row];
  assign o_stay_column  = head_stay.entry.column;
  assign o_next_column  = head_next.entry.column;

`ifndef SYNTHESIS
  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_count_r + flight_count <= QUEUE_FULL);

  a_head_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_head_valid |-> head_entry_r == queue_r[head_r]);

  a_arrive_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arrive |-> queue_count_r < QUEUE_FULL || pop);

  a_degree_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write_valid |-> degree_r[i_write_buffer][i_write_entry.row] < degree_t'(ROW_DEG_MAX));

  a_write_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write_valid |-> i_write_address < edge_addr_t'(CIRC_MAX));
`endif

endmodule
