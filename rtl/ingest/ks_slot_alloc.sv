module ks_slot_alloc
  import ks_pkg::*;
  import ks_ingest_pkg::*;
#(
    parameter  int NUM_PORTS = 4,
    parameter  int NUM_SLOTS = 16,
    parameter  int NUM_TAGS  = 128,
    localparam int COUNT_W   = $clog2(NUM_SLOTS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // requests and grants
    input  logic          i_req_valid,
    output logic          o_req_ready,
    input  slot_request_t i_req,
    output logic          o_grant_valid,
    output slot_grant_t   o_grant,

    // closes and releases
    input logic  i_close_valid,
    input slot_t i_close_slot,
    input logic  i_close_replica,
    input logic  i_free_valid,
    input slot_t i_free_slot,
    input logic  i_load_end_valid,
    input slot_t i_load_end_slot,

    input code_params_t i_params[NUM_PARAMS],

    // first-beat checks, answered a cycle later
    input  logic       i_start_valid    [NUM_PORTS],
    input  xfer_id_t   i_start_xfer     [NUM_PORTS],
    output logic       o_start_rsp_valid[NUM_PORTS],
    output start_rsp_t o_start_rsp      [NUM_PORTS],

    // write checks of the id shown in the previous cycle, and ends answered after their check
    input  xfer_id_t i_wr_xfer[NUM_PORTS],
    output logic     o_wr_ok  [NUM_PORTS],
    input  logic     i_wr_end [NUM_PORTS],

    input  logic [NUM_SLOTS-1:0] i_write_busy,
    output logic [  COUNT_W-1:0] o_free_count
);

  localparam int LIST_W = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1;

  typedef logic [LIST_W-1:0] index_t;

  typedef struct packed {
    tag_t     tag;
    code_id_t code;
    version_t version;
  } owner_t;

  function automatic index_t slot_index(input slot_t slot);
    return (int'(slot) < NUM_SLOTS) ? index_t'(slot) : '0;
  endfunction

  function automatic logic [LIST_W-1:0] list_next(input logic [LIST_W-1:0] position,
                                                  input int unsigned steps);
    int unsigned sum;
    sum = int'(position) + steps;
    if (sum >= NUM_SLOTS) sum = sum - NUM_SLOTS;
    return LIST_W'(sum);
  endfunction

  // slot table
  logic          [         NUM_SLOTS-1:0] allocated_r;
  logic          [         NUM_SLOTS-1:0] allocated_nxt;
  logic          [         NUM_SLOTS-1:0] pending_r;
  logic          [         NUM_SLOTS-1:0] pending_nxt;
  owner_t                                 owner_r            [NUM_SLOTS];
  gen_t                                   gen_r              [NUM_SLOTS];
  logic          [             KEY_W-1:0] key_r              [NUM_SLOTS] [REPLICAS];
  xfer_state_e                            state_r            [NUM_SLOTS] [REPLICAS];
  xfer_state_e                            state_nxt          [NUM_SLOTS] [REPLICAS];
  logic          [            PORT_W-1:0] port_r             [NUM_SLOTS] [REPLICAS];
  logic          [            PORT_W-1:0] port_nxt           [NUM_SLOTS] [REPLICAS];

  // free list
  slot_t                                  list_r             [NUM_SLOTS];
  logic          [            LIST_W-1:0] head_r;
  logic          [           COUNT_W-1:0] count_r;

  // request queue and allocation
  logic                                   queue_valid;
  slot_request_t                          queue_head;
  logic          [$clog2(NUM_TAGS+1)-1:0] queue_count_unused;
  logic                                   queue_full_unused;
  logic                                   queue_empty_unused;
  logic                                   allocate;
  slot_t                                  alloc_slot;
  logic                                   grant_valid_r;
  gen_t                                   alloc_gen;

  // releases and returns
  logic          [         NUM_SLOTS-1:0] release_now;
  logic          [         NUM_SLOTS-1:0] returnable;
  logic          [         NUM_SLOTS-1:0] return_grant;
  index_t                                 return_index;
  logic                                   return_valid;
  slot_t                                  return_slot;

  // checks
  logic                                   start_pass         [NUM_PORTS];
  logic                                   wr_ok_nxt          [NUM_PORTS];

  ks_fifo #(
      .WIDTH($bits(slot_request_t)),
      .DEPTH(NUM_TAGS)
  ) request_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_req_valid),
      .o_push_ready(o_req_ready),
      .i_push_data (i_req),
      .o_pop_valid (queue_valid),
      .i_pop_ready (allocate),
      .o_pop_data  (queue_head),
      .o_count     (queue_count_unused),
      .o_full      (queue_full_unused),
      .o_empty     (queue_empty_unused)
  );

  assign allocate = queue_valid && count_r != '0;
  assign alloc_slot = list_r[head_r];
  assign alloc_gen = gen_r[slot_index(alloc_slot)] + 1'b1;

  // released slots whose writes have landed
  assign returnable = pending_r & ~i_write_busy;
  assign return_slot = slot_t'(return_index);

  // releases
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      release_now[s] = allocated_r[s] &&
          ((i_free_valid && int'(i_free_slot) == s) ||
           (i_load_end_valid && int'(i_load_end_slot) == s));
    end
  end

  // first-beat checks, the lower port winning a transfer started twice in one cycle
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      index_t s;
      logic   duplicate;
      s = slot_index(i_start_xfer[p].slot);
      duplicate = 1'b0;
      for (int q = 0; q < p; q++) begin
        if (i_start_valid[q] && i_start_xfer[q] == i_start_xfer[p]) duplicate = 1'b1;
      end
      start_pass[p] = i_start_valid[p] && !duplicate && int'(i_start_xfer[p].slot) < NUM_SLOTS &&
          allocated_r[s] && gen_r[s] == i_start_xfer[p].gen &&
          state_r[s][i_start_xfer[p].replica] == XFER_OPEN &&
          i_params[param_index(owner_r[s].code, owner_r[s].version)].valid;
    end
  end

  // transfer states; a close or release in the same cycle overrides a start or an end
  always_comb begin
    allocated_nxt = allocated_r;
    pending_nxt   = pending_r;
    state_nxt     = state_r;
    port_nxt      = port_r;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (start_pass[p]) begin
        state_nxt[slot_index(i_start_xfer[p].slot)][i_start_xfer[p].replica] = XFER_RECEIVING;
        port_nxt[slot_index(i_start_xfer[p].slot)][i_start_xfer[p].replica]  = PORT_W'(p);
      end
      // an end answered after a close of its transfer leaves it closed
      if (i_wr_end[p] && state_r[slot_index(
              i_wr_xfer[p].slot
          )][i_wr_xfer[p].replica] == XFER_RECEIVING) begin
        state_nxt[slot_index(i_wr_xfer[p].slot)][i_wr_xfer[p].replica] = XFER_DONE;
      end
    end
    if (i_close_valid && allocated_r[slot_index(
            i_close_slot
        )] && int'(i_close_slot) < NUM_SLOTS) begin
      state_nxt[slot_index(i_close_slot)][i_close_replica] = XFER_CLOSED;
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (release_now[s]) begin
        allocated_nxt[s] = 1'b0;
        pending_nxt[s]   = 1'b1;
        for (int r = 0; r < REPLICAS; r++) state_nxt[s][r] = XFER_CLOSED;
      end
    end
    pending_nxt = pending_nxt & ~return_grant;
    if (allocate) begin
      allocated_nxt[slot_index(alloc_slot)] = 1'b1;
      for (int r = 0; r < REPLICAS; r++) begin
        state_nxt[slot_index(alloc_slot)][r] = queue_head.open[r] ? XFER_OPEN : XFER_CLOSED;
      end
    end
  end

  // A write check looks at the table as it will stand in the next cycle, when the soft buffer
  // grants or drops the word, so a close or release in this cycle already fails it.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      index_t s;
      s = slot_index(i_wr_xfer[p].slot);
      wr_ok_nxt[p] = int'(i_wr_xfer[p].slot) < NUM_SLOTS && allocated_nxt[s] &&
          gen_r[s] == i_wr_xfer[p].gen &&
          state_nxt[s][i_wr_xfer[p].replica] == XFER_RECEIVING &&
          int'(port_nxt[s][i_wr_xfer[p].replica]) == p;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) o_wr_ok[p] <= 1'b0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) o_wr_ok[p] <= wr_ok_nxt[p];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      allocated_r <= '0;
      pending_r   <= '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        gen_r[s] <= '0;
        for (int r = 0; r < REPLICAS; r++) begin
          state_r[s][r] <= XFER_CLOSED;
          port_r[s][r]  <= '0;
        end
      end
    end else begin
      allocated_r <= allocated_nxt;
      pending_r   <= pending_nxt;
      state_r     <= state_nxt;
      port_r      <= port_nxt;
      if (allocate) gen_r[slot_index(alloc_slot)] <= alloc_gen;
    end
  end

  always_ff @(posedge i_clk) begin
    if (allocate) begin
      owner_r[slot_index(
          alloc_slot
      )] <=
      '{tag: queue_head.tag, code: queue_head.code, version: queue_head.version};
      key_r[slot_index(alloc_slot)][0] <= xorshift_step(locator_seed(queue_head.locator_a));
      key_r[slot_index(alloc_slot)][1] <= xorshift_step(locator_seed(queue_head.locator_b));
    end
  end

  // Returnable slots go back one a cycle in round-robin order. A lowest-first pick would let
  // low slots that are granted and released within a few cycles hold a high slot back forever.
  ks_rr_arb #(
      .N(NUM_SLOTS)
  ) return_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_request    (returnable),
      .i_advance    (return_valid),
      .o_grant      (return_grant),
      .o_grant_index(return_index),
      .o_grant_valid(return_valid)
  );

  // free list, every slot on it after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      count_r <= COUNT_W'(NUM_SLOTS);
      for (int s = 0; s < NUM_SLOTS; s++) list_r[s] <= slot_t'(s);
    end else begin
      if (allocate) head_r <= list_next(head_r, 1);
      if (return_valid) list_r[list_next(head_r, int'(count_r))] <= return_slot;
      count_r <= count_r + COUNT_W'(return_valid) - COUNT_W'(allocate);
    end
  end

  assign o_free_count  = count_r;
  assign o_grant_valid = grant_valid_r && i_rst_n;

  // grants and check answers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_valid_r <= 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) o_start_rsp_valid[p] <= 1'b0;
    end else begin
      grant_valid_r <= allocate;
      for (int p = 0; p < NUM_PORTS; p++) o_start_rsp_valid[p] <= i_start_valid[p];
    end
  end

  always_ff @(posedge i_clk) begin
    if (allocate) o_grant <= '{tag: queue_head.tag, slot: alloc_slot, gen: alloc_gen};
    for (int p = 0; p < NUM_PORTS; p++) begin
      index_t s;
      s = slot_index(i_start_xfer[p].slot);
      o_start_rsp[p] <= '{
          pass: start_pass[p],
          tag: owner_r[s].tag,
          code: owner_r[s].code,
          version: owner_r[s].version,
          key: key_r[s][i_start_xfer[p].replica]
      };
    end
  end

`ifndef SYNTHESIS
  logic [NUM_SLOTS-1:0] listed;

  always_comb begin
    listed = '0;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      if (i < int'(count_r)) listed[slot_index(list_r[list_next(head_r, i)])] = 1'b1;
    end
  end

  a_grant_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) allocate |-> !allocated_r[slot_index(
      alloc_slot
  )] && !pending_r[slot_index(
      alloc_slot
  )]);
  a_slot_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      allocate |-> int'(alloc_slot) < NUM_SLOTS);
  a_free_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free_valid |-> int'(i_free_slot) < NUM_SLOTS && allocated_r[slot_index(
      i_free_slot
  )]);
  a_load_end_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_end_valid |->
      int'(i_load_end_slot) < NUM_SLOTS && allocated_r[slot_index(
      i_load_end_slot
  )]);
  a_one_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_free_valid && i_load_end_valid && i_free_slot == i_load_end_slot));
  a_slots_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) + $countones(
      allocated_r
  ) + $countones(
      pending_r
  ) == NUM_SLOTS);
  a_list_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      listed
  ) == int'(count_r) && (listed & (allocated_r | pending_r)) == '0);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic     checked_r;
    xfer_id_t checked_xfer_r;

    always_ff @(posedge i_clk) begin
      checked_r      <= o_wr_ok[p];
      checked_xfer_r <= i_wr_xfer[p];
    end

    a_end_after_check :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_end[p] |-> checked_r);

    // a word that holds a passed check keeps its slot off the free list until it is answered
    a_checked_slot_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_wr_ok[p] |-> allocated_r[slot_index(
        checked_xfer_r.slot
    )] && !pending_r[slot_index(
        checked_xfer_r.slot
    )] && gen_r[slot_index(
        checked_xfer_r.slot
    )] == checked_xfer_r.gen && state_r[slot_index(
        checked_xfer_r.slot
    )][checked_xfer_r.replica] == XFER_RECEIVING);
  end

  // the owner and generation of a slot are written only by its allocation
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_owner
    a_one_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        allocated_r[s] |-> !(allocate && int'(alloc_slot) == s));
  end
`endif

endmodule
