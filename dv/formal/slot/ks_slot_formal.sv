module ks_slot_formal
  import ks_pkg::*;
  import ks_ingest_pkg::*;
#(
    parameter  int NUM_PORTS = 2,
    parameter  int NUM_SLOTS = 4,
    parameter  int NUM_TAGS  = 4,
    localparam int COUNT_W   = $clog2(NUM_SLOTS + 1)
) (
    input logic          i_clk,
    input logic          i_rst_n,
    input logic          i_req_valid,
    input slot_request_t i_req,
    input logic          i_close_valid,
    input slot_t         i_close_slot,
    input logic          i_close_replica,
    input logic          i_free_valid,
    input slot_t         i_free_slot,
    input logic          i_load_end_valid,
    input slot_t         i_load_end_slot,
    input code_params_t  i_params        [NUM_PARAMS],
    input logic          i_start_valid   [ NUM_PORTS],
    input xfer_id_t      i_start_xfer    [ NUM_PORTS],
    input logic          i_wr_valid      [ NUM_PORTS],
    input write_req_t    i_wr_req        [ NUM_PORTS],
    input logic          i_cal_rd_valid,
    input slot_t         i_cal_rd_slot,
    input column_t       i_cal_rd_column,
    input logic          i_load_rd_valid,
    input slot_t         i_load_rd_slot,
    input column_t       i_load_rd_column
);

  // reset in the first cycle, free afterwards
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!i_rst_n);
    if (i_rst_n) begin
      assume (!i_cal_rd_valid || int'(i_cal_rd_slot) < NUM_SLOTS);
      assume (!i_load_rd_valid || int'(i_load_rd_slot) < NUM_SLOTS);
    end
  end

`ifdef FORMAL_PROGRESS
  // Locators feed only the scrambler keys, so the progress check holds them at zero to stay short.
  always_comb assume (i_req.locator_a == '0 && i_req.locator_b == '0);
`endif

  // the allocator and the bank arbitration, wired as in the sense path
  logic                        req_ready;
  logic                        grant_valid;
  slot_grant_t                 grant;
  logic                        start_rsp_valid    [NUM_PORTS];
  start_rsp_t                  start_rsp          [NUM_PORTS];
  xfer_id_t                    wr_xfer            [NUM_PORTS];
  logic                        wr_ok              [NUM_PORTS];
  logic                        wr_end             [NUM_PORTS];
  logic                        wr_grant           [NUM_PORTS];
  logic                        wr_reject          [NUM_PORTS];
  logic        [NUM_SLOTS-1:0] write_busy;
  logic        [  COUNT_W-1:0] free_count;
  logic        [    LANES-1:0] wr_data            [NUM_PORTS] [PLANES];
  logic                        cal_rd_ready;
  logic                        cal_rd_data_valid;
  logic                        load_rd_ready;
  logic                        load_rd_data_valid;
  logic        [    LANES-1:0] rd_data            [ REPLICAS] [PLANES];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign wr_xfer[p] = i_wr_req[p].xfer;
    assign wr_end[p]  = wr_grant[p] && i_wr_req[p].end_packet;
    for (genvar plane = 0; plane < PLANES; plane++) begin : g_plane
      assign wr_data[p][plane] = '0;
    end
  end

  ks_slot_alloc #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_SLOTS(NUM_SLOTS),
      .NUM_TAGS (NUM_TAGS)
  ) allocator (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_req_valid      (i_req_valid),
      .o_req_ready      (req_ready),
      .i_req            (i_req),
      .o_grant_valid    (grant_valid),
      .o_grant          (grant),
      .i_close_valid    (i_close_valid),
      .i_close_slot     (i_close_slot),
      .i_close_replica  (i_close_replica),
      .i_free_valid     (i_free_valid),
      .i_free_slot      (i_free_slot),
      .i_load_end_valid (i_load_end_valid),
      .i_load_end_slot  (i_load_end_slot),
      .i_params         (i_params),
      .i_start_valid    (i_start_valid),
      .i_start_xfer     (i_start_xfer),
      .o_start_rsp_valid(start_rsp_valid),
      .o_start_rsp      (start_rsp),
      .i_wr_xfer        (wr_xfer),
      .o_wr_ok          (wr_ok),
      .i_wr_end         (wr_end),
      .i_write_busy     (write_busy),
      .o_free_count     (free_count)
  );

  ks_soft_buffer #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_SLOTS(NUM_SLOTS)
  ) buffer (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_wr_valid          (i_wr_valid),
      .i_wr_req            (i_wr_req),
      .i_wr_data           (wr_data),
      .i_wr_ok             (wr_ok),
      .o_wr_grant          (wr_grant),
      .o_wr_reject         (wr_reject),
      .o_write_busy        (write_busy),
      .i_cal_rd_valid      (i_cal_rd_valid),
      .o_cal_rd_ready      (cal_rd_ready),
      .i_cal_rd_slot       (i_cal_rd_slot),
      .i_cal_rd_column     (i_cal_rd_column),
      .o_cal_rd_data_valid (cal_rd_data_valid),
      .i_load_rd_valid     (i_load_rd_valid),
      .o_load_rd_ready     (load_rd_ready),
      .i_load_rd_slot      (i_load_rd_slot),
      .i_load_rd_column    (i_load_rd_column),
      .o_load_rd_data_valid(load_rd_data_valid),
      .o_rd_data           (rd_data)
  );

  // A port holds its word up to and including the cycle of its answer, as the ingest does.
  logic       held_r    [NUM_PORTS];
  write_req_t held_req_r[NUM_PORTS];

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      held_r[p]     <= i_rst_n && i_wr_valid[p] && !wr_grant[p] && !wr_reject[p];
      held_req_r[p] <= i_wr_req[p];
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_rst_n && !first_r && held_r[p]) assume (i_wr_valid[p] && i_wr_req[p] == held_req_r[p]);
    end
  end

  ks_slot_props #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_SLOTS(NUM_SLOTS),
      .NUM_TAGS (NUM_TAGS)
  ) props (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .req_valid      (i_req_valid),
      .req_ready      (req_ready),
      .req_tag        (i_req.tag),
      .grant_valid    (grant_valid),
      .grant          (grant),
      .close_valid    (i_close_valid),
      .close_slot     (i_close_slot),
      .close_replica  (i_close_replica),
      .free_valid     (i_free_valid),
      .free_slot      (i_free_slot),
      .load_end_valid (i_load_end_valid),
      .load_end_slot  (i_load_end_slot),
      .start_valid    (i_start_valid),
      .start_xfer     (i_start_xfer),
      .start_rsp_valid(start_rsp_valid),
      .start_rsp      (start_rsp),
      .wr_req         (i_wr_req),
      .wr_ok          (wr_ok),
      .wr_grant       (wr_grant),
      .wr_reject      (wr_reject),
      .landed         (buffer.slice_busy),
      .cal_rd_fire    (i_cal_rd_valid && cal_rd_ready),
      .cal_rd_slot    (i_cal_rd_slot),
      .load_rd_fire   (i_load_rd_valid && load_rd_ready),
      .load_rd_slot   (i_load_rd_slot),
      .load_rd_answer (load_rd_data_valid),
      .free_count     (free_count),
      .return_valid   (allocator.return_valid),
      .return_slot    (allocator.return_slot)
  );

  // Proof helpers: the allocator's tables, free list and request queue match the reference state.
  localparam int LIST_W = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1;
  localparam int QUEUE_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1;

  logic [NUM_SLOTS-1:0] listed;
  logic [NUM_SLOTS-1:0] listed_twice;
  logic [NUM_SLOTS-1:0] allocated;
  logic [NUM_SLOTS-1:0] busy_banks;

  always_comb begin
    listed = '0;
    listed_twice = '0;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      if (i < int'(allocator.count_r)) begin
        if (listed[LIST_W'(allocator.list_r[LIST_W'((int'(allocator.head_r)+i)%NUM_SLOTS)])])
          listed_twice[LIST_W'(allocator.list_r[LIST_W'((int'(allocator.head_r) + i) % NUM_SLOTS)])] = 1'b1;
        listed[LIST_W'(allocator.list_r[LIST_W'((int'(allocator.head_r)+i)%NUM_SLOTS)])] = 1'b1;
      end
    end
  end

  always_comb begin
    if (i_rst_n && !first_r) begin
      h_allocated : assert (allocator.allocated_r == props.owned);
      h_pending : assert (allocator.pending_r == props.released_r);
      h_list_count :
      assert (int'(allocator.count_r) <= NUM_SLOTS && int'(allocator.head_r) < NUM_SLOTS);
      h_owned_or_released : assert ((props.owned & props.released_r) == '0);
      h_list_once : assert (listed_twice == '0);
      h_list_free : assert ((listed & (props.owned | props.released_r)) == '0);
      h_queue_count :
      assert (int'(allocator.request_queue.count_r) + int'(grant_valid) ==
          int'(props.queue_count_r));
      h_queue_ready :
      assert (int'(allocator.request_queue.count_r) <= NUM_TAGS &&
          allocator.request_queue.push_ready_r ==
          (int'(allocator.request_queue.count_r) != NUM_TAGS));
      h_queue_pointers :
      assert (allocator.request_queue.g_flops.wr_ptr_r ==
          QUEUE_W'(allocator.request_queue.g_flops.rd_ptr_r + allocator.request_queue.count_r));
      h_queue_head :
      assert (QUEUE_W'(props.queue_head_r + QUEUE_W'(grant_valid)) ==
          allocator.request_queue.g_flops.rd_ptr_r);
      h_wait : assert (props.wait_r == '0 || grant_valid);
      h_cal_read_owned :
      assert (!buffer.cal_valid_r || props.owned_r[LIST_W'(buffer.cal_req_r.slot)] ||
          (props.released_r[LIST_W'(buffer.cal_req_r.slot)] &&
          props.released_age_r[LIST_W'(buffer.cal_req_r.slot)] == '0));
    end
  end

  // Every load read in the queue or the read path is in the reference list, so the release rules
  // keep queued loads off released slots.
  localparam int LOAD_INDEX_W = $clog2(SOFT_READ_LATENCY + 1);

  logic [LOAD_INDEX_W-1:0] load_head_index;
  logic [LOAD_INDEX_W-1:0] load_skid_index;

  assign load_skid_index = LOAD_INDEX_W'(props.load_count_r - 1'b1);
  assign load_head_index = LOAD_INDEX_W'(props.load_count_r - 1'b1 -
      LOAD_INDEX_W'(buffer.load_skid_valid_r));

  always_comb begin
    if (i_rst_n && !first_r) begin
      h_load_count :
      assert (int'(props.load_count_r) == $countones(
          buffer.load_stage_r
      ) + int'(buffer.load_valid_r) + int'(buffer.load_skid_valid_r));
      h_load_skid_behind_head : assert (!buffer.load_skid_valid_r || buffer.load_valid_r);
      h_load_head :
      assert (!buffer.load_valid_r || props.load_list_r[load_head_index] == buffer.load_req_r.slot);
      h_load_skid :
      assert (!buffer.load_skid_valid_r ||
          props.load_list_r[load_skid_index] == buffer.load_skid_r.slot);
      h_load_read_owned :
      assert ((!buffer.load_valid_r || (int'(buffer.load_req_r.slot) < NUM_SLOTS &&
          props.owned_r[LIST_W'(buffer.load_req_r.slot)])) &&
          (!buffer.load_skid_valid_r || (int'(buffer.load_skid_r.slot) < NUM_SLOTS &&
          props.owned_r[LIST_W'(buffer.load_skid_r.slot)])));
    end
  end

  logic [NUM_PORTS-1:0] data_grant_r;
  logic [NUM_PORTS-1:0] held_twice_r;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      data_grant_r[p] <= wr_grant[p] && i_wr_req[p].data_en;
      held_twice_r[p] <= held_r[p] && !wr_grant[p] && !wr_reject[p];
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_helpers
    always_comb begin
      if (i_rst_n && !first_r) begin
        h_answer_held : assert (!(wr_grant[p] || wr_reject[p]) || held_r[p]);
        h_one_answer : assert (!(wr_grant[p] && wr_reject[p]));
        h_shown : assert (!held_r[p] || buffer.xfer_r[p] == held_req_r[p].xfer);
        h_port_register_range :
        assert (!buffer.held_valid_r[p] || int'(buffer.held_req_r[p].xfer.slot) < NUM_SLOTS);
        h_port_register_released :
        assert (!(buffer.held_valid_r[p] && buffer.held_req_r[p].data_en &&
            props.released_r[LIST_W'(buffer.held_req_r[p].xfer.slot)]) ||
            int'(props.released_age_r[LIST_W'(buffer.held_req_r[p].xfer.slot)]) <= 2 * NUM_PORTS);
      end
    end
  end

  // data words of each slot in the port registers, the channel, the group copy and the slice
  logic [2:0] staged[NUM_SLOTS];

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      staged[s] = 3'(buffer.channel_write_r[s]) + 3'(buffer.slot_write_r[s]) +
          3'(buffer.slice_busy[s]);
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (buffer.held_valid_r[p] && buffer.held_req_r[p].data_en &&
            int'(buffer.held_req_r[p].xfer.slot) == s) begin
          staged[s] = staged[s] + 3'd1;
        end
      end
    end
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot_helpers
    always_comb begin
      if (i_rst_n && !first_r && buffer.group_rst_n_r[0]) begin
        h_in_flight : assert (int'(props.in_flight[s]) == int'(staged[s]));
        h_write_busy : assert (write_busy[s] == (props.in_flight[s] != '0));
      end
    end

    always_comb begin
      if (i_rst_n && !first_r) begin
        h_list_range : assert (int'(allocator.list_r[s]) < NUM_SLOTS);
        h_gen : assert (allocator.gen_r[s] == props.gen[s]);
        h_owner : assert (!props.owned[s] || allocator.owner_r[s].tag == props.owner[s]);
      end
    end

    for (genvar r = 0; r < REPLICAS; r++) begin : g_replica
      always_comb begin
        if (i_rst_n && !first_r) begin
          h_receiving :
          assert (allocator.state_r[s][r] != XFER_RECEIVING ||
              (props.receiving[s][r] && allocator.port_r[s][r] == props.holder[s][r]));
          h_closed : assert (props.owned[s] || allocator.state_r[s][r] == XFER_CLOSED);
        end
      end
    end
  end

  slot_request_t queued_request[NUM_TAGS];

  for (genvar i = 0; i < NUM_TAGS; i++) begin : g_queue_helpers
    assign queued_request[i] = slot_request_t'(allocator.request_queue.g_flops.entries[QUEUE_W'(
        allocator.request_queue.g_flops.rd_ptr_r + QUEUE_W'(i))]);

    always_comb begin
      if (i_rst_n && !first_r && i < int'(allocator.request_queue.count_r)) begin
        h_queue_entry :
        assert (queued_request[i].tag ==
            props.queue_r[QUEUE_W'(props.queue_head_r + QUEUE_W'(grant_valid) + QUEUE_W'(i))]);
      end
    end
  end

  // reachability
  always_comb begin
    if (i_rst_n) begin
      c_all_granted : cover (free_count == '0 && props.released_r == '0);
      c_late_return : cover (props.released_age_r[3] == 3'd4);
      c_return_after_write : cover (allocator.return_valid && props.counted != '0);
      c_two_writes : cover (wr_grant[1] && i_wr_req[1].data_en && data_grant_r[0]);
      c_dropped_waiting : cover (wr_reject[0] && held_twice_r[0]);
    end
  end

endmodule
