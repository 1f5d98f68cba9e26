module ks_slot_props
  import ks_pkg::*;
  import ks_ingest_pkg::*;
#(
    parameter  int NUM_PORTS    = 4,
    parameter  int NUM_SLOTS    = 16,
    parameter  int NUM_TAGS     = 128,
    parameter  int RETURN_BOUND = NUM_SLOTS + 2 * NUM_PORTS + 6,
    localparam int COUNT_W      = $clog2(NUM_SLOTS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // requests and grants
    input logic        req_valid,
    input logic        req_ready,
    input tag_t        req_tag,
    input logic        grant_valid,
    input slot_grant_t grant,

    // closes and releases
    input logic  close_valid,
    input slot_t close_slot,
    input logic  close_replica,
    input logic  free_valid,
    input slot_t free_slot,
    input logic  load_end_valid,
    input slot_t load_end_slot,

    // first-beat and write checks
    input logic       start_valid    [NUM_PORTS],
    input xfer_id_t   start_xfer     [NUM_PORTS],
    input logic       start_rsp_valid[NUM_PORTS],
    input start_rsp_t start_rsp      [NUM_PORTS],
    input write_req_t wr_req         [NUM_PORTS],
    input logic       wr_ok          [NUM_PORTS],
    input logic       wr_grant       [NUM_PORTS],
    input logic       wr_reject      [NUM_PORTS],

    // data words written at the macros in this cycle, and slot reads handshaken
    input logic  [NUM_SLOTS-1:0] landed,
    input logic                  cal_rd_fire,
    input slot_t                 cal_rd_slot,
    input logic                  load_rd_fire,
    input slot_t                 load_rd_slot,
    input logic                  load_rd_answer,

    // free list
    input logic  [COUNT_W-1:0] free_count,
    input logic                return_valid,
    input slot_t               return_slot
);

  localparam int SLOT_INDEX_W = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1;
  localparam int QUEUE_INDEX_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1;
  localparam int QUEUE_COUNT_W = $clog2(NUM_TAGS + 1);
  localparam int AGE_W = $clog2(RETURN_BOUND + 1);
  localparam int FLIGHT_W = $clog2(NUM_PORTS + 5);

  // load reads in the queue's head and skid entry and in each stage of the read path
  localparam int LOAD_READS = SOFT_READ_LATENCY + 1;
  localparam int LOAD_COUNT_W = $clog2(LOAD_READS + 1);

  // A request queue held in RAM answers three cycles later than one held in flops.
  localparam int GRANT_WAIT = ks_ram_pkg::use_flops($bits(slot_request_t), NUM_TAGS) ? 1 : 3;

  typedef logic [SLOT_INDEX_W-1:0] index_t;

  function automatic logic in_range(input slot_t slot);
    return int'(slot) < NUM_SLOTS;
  endfunction

  // reference state of every slot, a grant counting from its own cycle
  logic     [    NUM_SLOTS-1:0] owned_r;
  logic     [    NUM_SLOTS-1:0] owned;
  logic     [    NUM_SLOTS-1:0] released_r;
  tag_t                         owner_r         [ NUM_SLOTS];
  tag_t                         owner           [ NUM_SLOTS];
  gen_t                         gen_r           [ NUM_SLOTS];
  gen_t                         gen             [ NUM_SLOTS];
  logic     [    NUM_SLOTS-1:0] release_now;
  logic     [     FLIGHT_W-1:0] in_flight_r     [ NUM_SLOTS];
  logic     [     FLIGHT_W-1:0] in_flight       [ NUM_SLOTS];
  logic     [    NUM_SLOTS-1:0] counted;
  logic                         slices_ready_r;
  logic     [    NUM_SLOTS-1:0] checked;
  xfer_id_t                     wr_xfer_r       [ NUM_PORTS];
  logic                         wr_ok_r         [ NUM_PORTS];
  logic     [        AGE_W-1:0] released_age_r  [ NUM_SLOTS];

  // transfers that passed the first-beat check, and the port that holds each
  logic                         receiving_r     [ NUM_SLOTS] [REPLICAS];
  logic                         receiving       [ NUM_SLOTS] [REPLICAS];
  logic     [       PORT_W-1:0] holder_r        [ NUM_SLOTS] [REPLICAS];
  logic     [       PORT_W-1:0] holder          [ NUM_SLOTS] [REPLICAS];
  logic                         start_ok_r      [ NUM_PORTS];
  tag_t                         start_owner_r   [ NUM_PORTS];
  xfer_id_t                     start_xfer_r    [ NUM_PORTS];

  // slots of the load reads taken and not yet answered, oldest first
  slot_t                        load_list_r     [LOAD_READS];
  logic     [ LOAD_COUNT_W-1:0] load_count_r;
  logic     [    NUM_SLOTS-1:0] load_unanswered;

  // requests in arrival order
  tag_t                         queue_r         [  NUM_TAGS];
  logic     [QUEUE_INDEX_W-1:0] queue_head_r;
  logic     [QUEUE_COUNT_W-1:0] queue_count_r;
  logic                         req_fire;
  logic     [              2:0] wait_r;

  assign req_fire = req_valid && req_ready;

  always_comb begin
    owned = owned_r;
    owner = owner_r;
    gen   = gen_r;
    if (grant_valid) begin
      owned[index_t'(grant.slot)] = 1'b1;
      owner[index_t'(grant.slot)] = grant.tag;
      gen[index_t'(grant.slot)]   = grant.gen;
    end

    receiving = receiving_r;
    holder    = holder_r;
    in_flight = in_flight_r;
    checked   = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (start_rsp_valid[p] && start_rsp[p].pass) begin
        receiving[index_t'(start_xfer_r[p].slot)][start_xfer_r[p].replica] = 1'b1;
        holder[index_t'(start_xfer_r[p].slot)][start_xfer_r[p].replica] = PORT_W'(p);
      end
      if (wr_grant[p] && wr_req[p].data_en) begin
        in_flight[index_t'(wr_req[p].xfer.slot)] = in_flight[index_t'(wr_req[p].xfer.slot)] + 1'b1;
      end
      if (wr_ok[p]) checked[index_t'(wr_xfer_r[p].slot)] = 1'b1;
    end

    // the slices leave reset a cycle after i_rst_n, so a write landing before then is not counted
    counted = landed & {NUM_SLOTS{slices_ready_r}};

    for (int s = 0; s < NUM_SLOTS; s++) begin
      release_now[s] = (free_valid && int'(free_slot) == s) ||
          (load_end_valid && int'(load_end_slot) == s);
    end

    load_unanswered = '0;
    for (int i = 0; i < LOAD_READS; i++) begin
      if (i < int'(load_count_r) && in_range(load_list_r[i])) begin
        load_unanswered[index_t'(load_list_r[i])] = 1'b1;
      end
    end
    if (load_rd_fire && in_range(load_rd_slot)) load_unanswered[index_t'(load_rd_slot)] = 1'b1;
  end

  // The soft buffer answers load reads in the order it takes them, so each strobe answers the
  // oldest.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_count_r <= '0;
    end else begin
      load_count_r <= load_count_r + LOAD_COUNT_W'(load_rd_fire) - LOAD_COUNT_W'(load_rd_answer);
      if (load_rd_answer) begin
        for (int i = 0; i + 1 < LOAD_READS; i++) load_list_r[i] <= load_list_r[i+1];
      end
      if (load_rd_fire && int'(load_count_r) - int'(load_rd_answer) < LOAD_READS) begin
        load_list_r[int'(load_count_r)-int'(load_rd_answer)] <= load_rd_slot;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_r    <= '0;
      released_r <= '0;
      for (int s = 0; s < NUM_SLOTS; s++) in_flight_r[s] <= '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        gen_r[s] <= '0;
        released_age_r[s] <= '0;
        for (int r = 0; r < REPLICAS; r++) receiving_r[s][r] <= 1'b0;
      end
      for (int p = 0; p < NUM_PORTS; p++) start_ok_r[p] <= 1'b0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) in_flight_r[s] <= in_flight[s] - FLIGHT_W'(counted[s]);
      gen_r <= gen;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        owned_r[s] <= owned[s] && !release_now[s];
        if (release_now[s] && owned[s]) released_r[s] <= 1'b1;
        else if (return_valid && int'(return_slot) == s) released_r[s] <= 1'b0;
        if (released_r[s] && released_age_r[s] != AGE_W'(RETURN_BOUND)) begin
          released_age_r[s] <= released_age_r[s] + 1'b1;
        end else if (!released_r[s]) begin
          released_age_r[s] <= '0;
        end
        for (int r = 0; r < REPLICAS; r++) begin
          receiving_r[s][r] <= receiving[s][r] && owned[s] && !release_now[s] &&
              !(close_valid && int'(close_slot) == s && int'(close_replica) == r);
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (wr_grant[p] && wr_req[p].end_packet) begin
          receiving_r[index_t'(wr_req[p].xfer.slot)][wr_req[p].xfer.replica] <= 1'b0;
        end
        start_ok_r[p] <= start_valid[p] && in_range(
            start_xfer[p].slot
        ) && owned[index_t'(start_xfer[p].slot)] &&
            gen[index_t'(start_xfer[p].slot)] == start_xfer[p].gen;
      end
      if (grant_valid) begin
        for (int r = 0; r < REPLICAS; r++) receiving_r[index_t'(grant.slot)][r] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    owner_r  <= owner;
    holder_r <= holder;
    for (int p = 0; p < NUM_PORTS; p++) begin
      start_owner_r[p] <= owner[index_t'(start_xfer[p].slot)];
      start_xfer_r[p]  <= start_xfer[p];
      wr_xfer_r[p]     <= wr_req[p].xfer;
      wr_ok_r[p]       <= wr_ok[p];
    end
  end

  always_ff @(posedge i_clk) slices_ready_r <= i_rst_n;

  // request order, and cycles in which a request waits beside a free slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_head_r  <= '0;
      queue_count_r <= '0;
      wait_r        <= '0;
    end else begin
      if (req_fire) begin
        queue_r[QUEUE_INDEX_W'(int'(queue_head_r)+int'(queue_count_r))] <= req_tag;
      end
      if (grant_valid) queue_head_r <= queue_head_r + 1'b1;
      queue_count_r <= queue_count_r + QUEUE_COUNT_W'(req_fire) - QUEUE_COUNT_W'(grant_valid);
      if (queue_count_r != '0 && free_count != '0 && !grant_valid) begin
        wait_r <= wait_r + 3'(wait_r != 3'd7);
      end else begin
        wait_r <= '0;
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      m_free_owned : assume (!free_valid || (in_range(free_slot) && owned[index_t'(free_slot)]));
      m_load_end_owned :
      assume (!load_end_valid || (in_range(load_end_slot) && owned[index_t'(load_end_slot)]));
      m_one_release : assume (!(free_valid && load_end_valid && free_slot == load_end_slot));
      m_close_owned :
      assume (!close_valid || (in_range(close_slot) && owned[index_t'(close_slot)]));
      m_cal_read_owned :
      assume (!cal_rd_fire || (in_range(cal_rd_slot) && owned[index_t'(cal_rd_slot)]));
      m_load_read_owned :
      assume (!load_rd_fire || (in_range(load_rd_slot) && owned[index_t'(load_rd_slot)]));
      m_load_end_answered :
      assume (!load_end_valid || !in_range(
          load_end_slot
      ) || !load_unanswered[index_t'(load_end_slot)]);
      m_free_answered :
      assume (!free_valid || !in_range(free_slot) || !load_unanswered[index_t'(free_slot)]);

      a_load_data_requested : assert (!load_rd_answer || load_count_r != '0);
      a_load_reads_bounded : assert (int'(load_count_r) <= LOAD_READS);

      a_grant_free :
      assert (!grant_valid || (in_range(
          grant.slot
      ) && !owned_r[index_t'(grant.slot)] && !released_r[index_t'(grant.slot)]));
      a_grant_order :
      assert (!grant_valid || (queue_count_r != '0 && grant.tag == queue_r[queue_head_r]));
      a_grant_generation : assert (!grant_valid || grant.gen == gen_r[index_t'(grant.slot)] + 1'b1);
      a_return_released :
      assert (!return_valid || (released_r[index_t'(return_slot)] &&
          in_flight[index_t'(return_slot)] == '0 && !checked[index_t'(return_slot)]));
      a_slots_conserved :
      assert (int'(free_count) + $countones(owned) + $countones(released_r) == NUM_SLOTS);
      a_grant_wait : assert (int'(wait_r) <= GRANT_WAIT);
    end
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_landing
    always_comb begin
      if (i_rst_n) begin
        a_landed_granted : assert (!counted[s] || in_flight[s] != '0);
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    always_comb begin
      if (i_rst_n) begin
        a_start_owner :
        assert (!(start_rsp_valid[p] && start_rsp[p].pass) ||
            (start_ok_r[p] && start_rsp[p].tag == start_owner_r[p]));
        a_write_holder :
        assert (!wr_ok[p] || (in_range(
            wr_xfer_r[p].slot
        ) && owned[index_t'(wr_xfer_r[p].slot)] && gen[index_t'(wr_xfer_r[p].slot)] ==
            wr_xfer_r[p].gen && receiving[index_t'(wr_xfer_r[p].slot)][wr_xfer_r[p].replica] &&
            int'(holder[index_t'(wr_xfer_r[p].slot)][wr_xfer_r[p].replica]) == p));
        a_grant_checked : assert (!wr_grant[p] || wr_ok_r[p]);
      end
    end
  end

`ifdef FORMAL_PROGRESS
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    always_comb begin
      if (i_rst_n) begin
        a_return_bound : assert (released_age_r[s] != AGE_W'(RETURN_BOUND));
      end
    end
  end
`endif
`else
  // checks wait for the first reset, before which the registers may hold random values
  bit armed = 0;

  always @(posedge i_clk) if (!i_rst_n) armed <= 1;

  m_free_owned :
  assume property (@(posedge i_clk) disable iff (!armed || !i_rst_n) free_valid |-> in_range(
      free_slot
  ) && owned[index_t'(free_slot)]);
  m_load_end_owned :
  assume property (@(posedge i_clk) disable iff (!armed || !i_rst_n) load_end_valid |-> in_range(
      load_end_slot
  ) && owned[index_t'(load_end_slot)]);
  m_one_release :
  assume property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
      !(free_valid && load_end_valid && free_slot == load_end_slot));
  m_close_owned :
  assume property (@(posedge i_clk) disable iff (!armed || !i_rst_n) close_valid |-> in_range(
      close_slot
  ) && owned[index_t'(close_slot)]);
  m_cal_read_owned :
  assume property (@(posedge i_clk) disable iff (!armed || !i_rst_n) cal_rd_fire |-> in_range(
      cal_rd_slot
  ) && owned[index_t'(cal_rd_slot)]);
  m_load_read_owned :
  assume property (@(posedge i_clk) disable iff (!armed || !i_rst_n) load_rd_fire |-> in_range(
      load_rd_slot
  ) && owned[index_t'(load_rd_slot)]);
  m_load_end_answered :
  assume property (@(posedge i_clk) disable iff (!armed || !i_rst_n) load_end_valid && in_range(
      load_end_slot
  ) |-> !load_unanswered[index_t'(load_end_slot)]);
  m_free_answered :
  assume property (@(posedge i_clk) disable iff (!armed || !i_rst_n) free_valid && in_range(
      free_slot
  ) |-> !load_unanswered[index_t'(free_slot)]);

  a_load_data_requested :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n) load_rd_answer |-> load_count_r != '0);
  a_load_reads_bounded :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n) int'(load_count_r) <= LOAD_READS);

  a_grant_free :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n) grant_valid |-> in_range(
      grant.slot
  ) && !owned_r[index_t'(grant.slot)] && !released_r[index_t'(grant.slot)]);
  a_grant_order :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
      grant_valid |-> queue_count_r != '0 && grant.tag == queue_r[queue_head_r]);
  a_grant_generation :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
      grant_valid |-> grant.gen == gen_r[index_t'(grant.slot)] + 1'b1);
  a_return_released :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
      return_valid |-> released_r[index_t'(return_slot)] && in_flight[index_t'(return_slot)] == '0
      && !checked[index_t'(return_slot)]);
  a_slots_conserved :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n) int'(free_count) + $countones(
      owned
  ) + $countones(
      released_r
  ) == NUM_SLOTS);
  a_grant_wait :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
      queue_count_r != '0 && free_count != '0 |-> ##[0:GRANT_WAIT] grant_valid);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_start_owner :
    assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
        start_rsp_valid[p] && start_rsp[p].pass |-> start_ok_r[p]
        && start_rsp[p].tag == start_owner_r[p]);
    a_write_holder :
    assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n) wr_ok[p] |-> in_range(
        wr_xfer_r[p].slot
    ) && owned[index_t'(wr_xfer_r[p].slot)] && gen[index_t'(wr_xfer_r[p].slot)] ==
        wr_xfer_r[p].gen && receiving[index_t'(wr_xfer_r[p].slot)][wr_xfer_r[p].replica] &&
        int'(holder[index_t'(wr_xfer_r[p].slot)][wr_xfer_r[p].replica]) == p);
    a_grant_checked :
    assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n) wr_grant[p] |-> wr_ok_r[p]);
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    a_landed_granted :
    assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n) counted[s] |-> in_flight[s] != '0);
    a_return_bound :
    assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
        released_r[s] |-> ##[0:RETURN_BOUND-1] !released_r[s]);
  end
`endif

endmodule
