module ks_soft_buffer
  import ks_pkg::*;
  import ks_ingest_pkg::*;
#(
    parameter int NUM_PORTS = 4,
    parameter int NUM_SLOTS = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // port words, answered from registers a cycle after the grant
    input  logic                       i_wr_valid  [NUM_PORTS],
    input  write_req_t                 i_wr_req    [NUM_PORTS],
    input  logic       [    LANES-1:0] i_wr_data   [NUM_PORTS][PLANES],
    input  logic                       i_wr_ok     [NUM_PORTS],
    output logic                       o_wr_grant  [NUM_PORTS],
    output logic                       o_wr_reject [NUM_PORTS],
    output logic       [NUM_SLOTS-1:0] o_write_busy,

    // calibration reads
    input  logic    i_cal_rd_valid,
    output logic    o_cal_rd_ready,
    input  slot_t   i_cal_rd_slot,
    input  column_t i_cal_rd_column,
    output logic    o_cal_rd_data_valid,

    // load reads
    input  logic    i_load_rd_valid,
    output logic    o_load_rd_ready,
    input  slot_t   i_load_rd_slot,
    input  column_t i_load_rd_column,
    output logic    o_load_rd_data_valid,

    // read word of either client, qualified by its data-valid strobe
    output logic [LANES-1:0] o_rd_data[REPLICAS][PLANES]
);

  localparam int INDEX_W = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1;
  localparam int SELECT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int GROUP_SLOTS = 4;
  localparam int GROUPS = (NUM_SLOTS + GROUP_SLOTS - 1) / GROUP_SLOTS;

  // The slices stand in two rows, the first half of the slots on one side of the write channel
  // and the second half on the other, so the groups of each side are ORed before they meet.
  localparam int SIDES = (GROUPS > 1) ? 2 : 1;
  localparam int SIDE_GROUPS = (GROUPS + SIDES - 1) / SIDES;

  // request register, read stage, group copy, slice access, macro data, group OR, side OR and
  // output register
  localparam int READ_STAGES = 8;

  typedef logic [INDEX_W-1:0] index_t;

  typedef struct packed {
    slot_t   slot;
    column_t column;
  } read_req_t;

  function automatic index_t slot_index(input slot_t slot);
    return (int'(slot) < NUM_SLOTS) ? index_t'(slot) : '0;
  endfunction

  // read requests
  logic                         cal_valid_r;
  read_req_t                    cal_req_r;
  logic                         load_valid_r;
  read_req_t                    load_req_r;
  logic                         load_skid_valid_r;
  read_req_t                    load_skid_r;
  read_req_t                    load_in;
  logic                         load_in_fire;
  logic                         load_take;
  logic                         load_head_free;
  logic                         load_next_valid;
  read_req_t                    load_next;

  // slot reads taken this cycle, and the read stage
  logic       [  NUM_SLOTS-1:0] reading;
  logic       [  NUM_SLOTS-1:0] read_stage_r;
  column_t                      read_column_stage_r;

  // port words, their answers and the port registers
  xfer_id_t                     xfer_r              [NUM_PORTS];
  logic       [  NUM_PORTS-1:0] eligible;
  logic       [  NUM_PORTS-1:0] drop;
  logic       [  NUM_PORTS-1:0] accept;
  logic       [  NUM_PORTS-1:0] port_free;
  logic       [  NUM_PORTS-1:0] grant_r;
  logic       [  NUM_PORTS-1:0] reject_r;
  logic       [  NUM_PORTS-1:0] answered;
  logic       [  NUM_PORTS-1:0] held_valid_r;
  write_req_t                   held_req_r          [NUM_PORTS];
  logic       [      LANES-1:0] held_data_r         [NUM_PORTS] [  PLANES];

  // channel arbitration among the port registers
  logic       [  NUM_PORTS-1:0] request;
  logic       [  NUM_PORTS-1:0] take;
  logic       [   SELECT_W-1:0] take_index;
  logic                         take_valid;
  write_req_t                   taken_req;
  logic       [      LANES-1:0] taken_data          [   PLANES];

  // write channel
  logic                         channel_valid_r;
  logic       [   SELECT_W-1:0] channel_port_r;
  logic       [  NUM_SLOTS-1:0] channel_write_nxt;
  logic       [  NUM_SLOTS-1:0] channel_write_r;
  logic                         channel_replica_r;
  logic       [SLOT_ADDR_W-1:0] channel_addr_r;
  logic       [      LANES-1:0] channel_data_r      [   PLANES];
  logic       [  NUM_SLOTS-1:0] busy_nxt;
  logic       [  NUM_SLOTS-1:0] write_busy_r;

  // group copies of the channel and the read stage, with the slices' reset kept apart
  (* keep *) logic              group_rst_n_r       [   GROUPS];
  logic                         group_replica_r     [   GROUPS];
  logic       [SLOT_ADDR_W-1:0] group_addr_r        [   GROUPS];
  logic       [      LANES-1:0] group_data_r        [   GROUPS] [  PLANES];
  logic       [SLOT_ADDR_W-1:0] group_read_addr_r   [   GROUPS];
  logic       [  NUM_SLOTS-1:0] slot_write_r;
  logic       [  NUM_SLOTS-1:0] slot_read_r;

  // slice read words and the read tree
  logic       [  NUM_SLOTS-1:0] rd_valid;
  logic       [      LANES-1:0] rd_data             [NUM_SLOTS] [REPLICAS] [PLANES];
  logic       [  NUM_SLOTS-1:0] slice_busy;
  logic       [      LANES-1:0] group_word_r        [   GROUPS] [REPLICAS] [PLANES];
  logic       [      LANES-1:0] side_word_r         [    SIDES] [REPLICAS] [PLANES];
  logic                         side_valid;
  logic       [READ_STAGES-2:0] cal_stage_r;
  logic       [READ_STAGES-2:0] load_stage_r;

  if (READ_STAGES != SOFT_READ_LATENCY) begin : g_latency_mismatch
    $error("the read path of the soft buffer does not match SOFT_READ_LATENCY");
  end

  // calibration reads are never held back
  assign o_cal_rd_ready = i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cal_valid_r <= 1'b0;
    else cal_valid_r <= i_cal_rd_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_cal_rd_valid) cal_req_r <= '{slot: i_cal_rd_slot, column: i_cal_rd_column};
  end

  // Load reads share the one read port with calibration, so the head waits in every cycle that
  // takes a calibration read, whatever its slot. A skid entry behind the head keeps the ready
  // off the outcome.
  assign load_in = '{slot: i_load_rd_slot, column: i_load_rd_column};
  assign o_load_rd_ready = !load_skid_valid_r && i_rst_n;
  assign load_in_fire = i_load_rd_valid && o_load_rd_ready;
  assign load_take = load_valid_r && !cal_valid_r;
  assign load_head_free = !load_valid_r || load_take;

  always_comb begin
    load_next_valid = load_valid_r;
    load_next = load_req_r;
    if (load_head_free) begin
      load_next_valid = load_skid_valid_r || load_in_fire;
      load_next = load_skid_valid_r ? load_skid_r : load_in;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_valid_r      <= 1'b0;
      load_skid_valid_r <= 1'b0;
    end else begin
      load_valid_r <= load_next_valid;
      if (load_head_free) load_skid_valid_r <= 1'b0;
      else if (load_in_fire) load_skid_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    load_req_r <= load_next;
    if (!load_head_free && load_in_fire) load_skid_r <= load_in;
  end

  // A held load is no read of its slot, so the ports may write that slot while the load waits.
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      reading[s] = (cal_valid_r && int'(cal_req_r.slot) == s) ||
          (load_take && int'(load_req_r.slot) == s);
    end
  end

  // A read reaches its macros three cycles after it is taken, as does a word taken by the
  // channel, so the channel refuses a word in a cycle that takes a read of its slot.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) read_stage_r <= '0;
    else read_stage_r <= reading;
  end

  always_ff @(posedge i_clk) begin
    read_column_stage_r <= cal_valid_r ? cal_req_r.column : load_req_r.column;
  end

  // The allocator checks the transfer id that a port showed in the previous cycle against the
  // slot table of this cycle, so a word is decided only once its id has been shown for a cycle.
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PORTS; p++) xfer_r[p] <= i_wr_req[p].xfer;
  end

  // Port words are taken into the port registers only while their slot is not read, so a word
  // held behind reads of its slot waits at its port and keeps being checked. A port register
  // takes a new word only once it is empty, which keeps the arbitration off its load enable.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      answered[p] = grant_r[p] || reject_r[p];
      eligible[p] = i_wr_valid[p] && i_wr_req[p].xfer == xfer_r[p] && !answered[p];
      drop[p] = eligible[p] && !i_wr_ok[p];
      port_free[p] = !held_valid_r[p];
      accept[p] = eligible[p] && i_wr_ok[p] && port_free[p] &&
          !(i_wr_req[p].data_en && reading[slot_index(i_wr_req[p].xfer.slot)]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) held_valid_r <= '0;
    else held_valid_r <= accept | (held_valid_r & ~take);
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_free[p]) begin
        held_req_r[p]  <= i_wr_req[p];
        held_data_r[p] <= i_wr_data[p];
      end
    end
  end

  // answers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_r  <= '0;
      reject_r <= '0;
    end else begin
      grant_r  <= accept;
      reject_r <= drop;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      o_wr_grant[p]  = grant_r[p];
      o_wr_reject[p] = reject_r[p];
    end
  end

  // channel arbitration, from registers only
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      request[p] = held_valid_r[p] &&
          !(held_req_r[p].data_en && reading[slot_index(held_req_r[p].xfer.slot)]);
    end
  end

  ks_rr_arb #(
      .N(NUM_PORTS)
  ) channel_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_request    (request),
      .i_advance    (take_valid),
      .o_grant      (take),
      .o_grant_index(take_index),
      .o_grant_valid(take_valid)
  );

  always_comb begin
    taken_req = '0;
    for (int k = 0; k < PLANES; k++) taken_data[k] = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (take[p]) taken_req = taken_req | held_req_r[p];
      for (int k = 0; k < PLANES; k++) begin
        taken_data[k] = taken_data[k] | (held_data_r[p][k] & {LANES{take[p]}});
      end
    end
  end

  // channel register
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      channel_write_nxt[s] = take_valid && taken_req.data_en && int'(taken_req.xfer.slot) == s;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      channel_valid_r <= 1'b0;
      channel_write_r <= '0;
    end else begin
      channel_valid_r <= take_valid;
      channel_write_r <= channel_write_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_valid) begin
      channel_port_r    <= take_index;
      channel_replica_r <= taken_req.xfer.replica;
      channel_addr_r    <= SLOT_ADDR_W'(taken_req.column);
      channel_data_r    <= taken_data;
    end
  end

  // A data word is busy from its port register until its macro write. The slice's own stage is
  // tracked by the group copy of the cycle before, masked while that copy is still in reset.
  always_comb begin
    busy_nxt = channel_write_r;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (accept[p] && i_wr_req[p].data_en) busy_nxt[slot_index(i_wr_req[p].xfer.slot)] = 1'b1;
      if (held_valid_r[p] && held_req_r[p].data_en) begin
        busy_nxt[slot_index(held_req_r[p].xfer.slot)] = 1'b1;
      end
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (slot_write_r[s] && group_rst_n_r[s/GROUP_SLOTS]) busy_nxt[s] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) write_busy_r <= '0;
    else write_busy_r <= busy_nxt;
  end

  assign o_write_busy = write_busy_r;

  // Each group registers its own copy of the channel and the read stage beside its slices, and
  // its slices take their reset from the group's reset register. A copy loads only for its own
  // slots, which also keeps synthesis from merging the copies into one.
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    logic group_write;
    logic group_read;

    always_comb begin
      group_write = 1'b0;
      group_read  = 1'b0;
      for (int k = 0; k < GROUP_SLOTS; k++) begin
        if (g * GROUP_SLOTS + k < NUM_SLOTS) begin
          group_write = group_write || channel_write_r[g*GROUP_SLOTS+k];
          group_read  = group_read || read_stage_r[g*GROUP_SLOTS+k];
        end
      end
    end

    always_ff @(posedge i_clk) group_rst_n_r[g] <= i_rst_n;

    always_ff @(posedge i_clk) begin
      if (group_write) begin
        group_replica_r[g] <= channel_replica_r;
        group_addr_r[g]    <= channel_addr_r;
        group_data_r[g]    <= channel_data_r;
      end
      if (group_read) group_read_addr_r[g] <= SLOT_ADDR_W'(read_column_stage_r);
    end
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    always_ff @(posedge i_clk) begin
      if (!group_rst_n_r[s/GROUP_SLOTS]) begin
        slot_write_r[s] <= 1'b0;
        slot_read_r[s]  <= 1'b0;
      end else begin
        slot_write_r[s] <= channel_write_r[s];
        slot_read_r[s]  <= read_stage_r[s];
      end
    end

    ks_soft_slot slice (
        .i_clk            (i_clk),
        .i_rst_n          (group_rst_n_r[s/GROUP_SLOTS]),
        .i_read           (slot_read_r[s]),
        .i_read_addr      (group_read_addr_r[s/GROUP_SLOTS]),
        .i_channel_write  (slot_write_r[s]),
        .i_channel_replica(group_replica_r[s/GROUP_SLOTS]),
        .i_channel_addr   (group_addr_r[s/GROUP_SLOTS]),
        .i_channel_data   (group_data_r[s/GROUP_SLOTS]),
        .o_rd_valid       (rd_valid[s]),
        .o_rd_data        (rd_data[s]),
        .o_write_busy     (slice_busy[s])
    );
  end

  // group OR of the addressed slice's word, beside the group
  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int r = 0; r < REPLICAS; r++) begin
        for (int p = 0; p < PLANES; p++) begin
          logic [LANES-1:0] word;
          word = '0;
          for (int k = 0; k < GROUP_SLOTS; k++) begin
            if (g * GROUP_SLOTS + k < NUM_SLOTS) begin
              word = word | (rd_data[g*GROUP_SLOTS+k][r][p] & {LANES{rd_valid[g*GROUP_SLOTS+k]}});
            end
          end
          group_word_r[g][r][p] <= word;
        end
      end
    end
  end

  // The OR of each side is registered on its own side, so the words of one side cross the
  // channel once and synthesis cannot regroup the last OR across the sides.
  always_ff @(posedge i_clk) begin
    for (int side = 0; side < SIDES; side++) begin
      for (int r = 0; r < REPLICAS; r++) begin
        for (int p = 0; p < PLANES; p++) begin
          logic [LANES-1:0] word;
          word = '0;
          for (int k = 0; k < SIDE_GROUPS; k++) begin
            if (side * SIDE_GROUPS + k < GROUPS)
              word = word | group_word_r[side*SIDE_GROUPS+k][r][p];
          end
          side_word_r[side][r][p] <= word;
        end
      end
    end
  end

  assign side_valid = cal_stage_r[READ_STAGES-3] || load_stage_r[READ_STAGES-3];

  always_ff @(posedge i_clk) begin
    if (side_valid) begin
      for (int r = 0; r < REPLICAS; r++) begin
        for (int p = 0; p < PLANES; p++) begin
          logic [LANES-1:0] word;
          word = '0;
          for (int side = 0; side < SIDES; side++) word = word | side_word_r[side][r][p];
          o_rd_data[r][p] <= word;
        end
      end
    end
  end

  // data-valid strobes, one stage per register of the read path
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cal_stage_r  <= '0;
      load_stage_r <= '0;
    end else begin
      cal_stage_r  <= {cal_stage_r[READ_STAGES-3:0], cal_valid_r};
      load_stage_r <= {load_stage_r[READ_STAGES-3:0], load_take};
    end
  end

  assign o_cal_rd_data_valid  = cal_stage_r[READ_STAGES-2];
  assign o_load_rd_data_valid = load_stage_r[READ_STAGES-2];

`ifndef SYNTHESIS
  // slot checks start once every group has left reset
  logic slices_out_of_reset;

  always_comb begin
    slices_out_of_reset = i_rst_n;
    for (int g = 0; g < GROUPS; g++) slices_out_of_reset = slices_out_of_reset && group_rst_n_r[g];
  end

  // The slices leave reset a cycle after the central registers, so a read taken before a reset
  // can still show at a slice after it. The bus check starts once such reads have drained.
  logic [3:0] settle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) settle_r <= '0;
    else if (int'(settle_r) != READ_STAGES) settle_r <= settle_r + 1'b1;
  end

  logic [NUM_SLOTS-1:0] held_busy;

  always_comb begin
    held_busy = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (held_valid_r[p] && held_req_r[p].data_en) begin
        held_busy[slot_index(held_req_r[p].xfer.slot)] = 1'b1;
      end
    end
  end

  a_one_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(take));
  a_one_word_on_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(channel_write_r));
  a_channel_matches_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && take_valid |=> channel_valid_r && channel_port_r == $past(
      take_index
  ));
  a_take_not_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (channel_write_nxt & reading) == '0);
  a_busy_register :
  assert property (@(posedge i_clk) disable iff (!slices_out_of_reset)
      o_write_busy == (held_busy | channel_write_r | slot_write_r | slice_busy));

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_check
    // every channel write reaches its group copy and then its macros exactly once
    a_channel_to_group :
    assert property (@(posedge i_clk) disable iff (!slices_out_of_reset)
        channel_write_r[s] |=> slot_write_r[s] ##1 slice_busy[s]);
    a_group_from_channel :
    assert property (@(posedge i_clk) disable iff (!slices_out_of_reset) slot_write_r[s] |-> $past(
        channel_write_r[s]
    ));
    a_written_from_group :
    assert property (@(posedge i_clk) disable iff (!slices_out_of_reset) slice_busy[s] |-> $past(
        slot_write_r[s]
    ));
    a_read_stage_to_group :
    assert property (@(posedge i_clk) disable iff (!slices_out_of_reset) slot_read_r[s] == $past(
        read_stage_r[s]
    ));
    // every read taken reaches its slice and returns its word exactly once
    a_read_to_slice :
    assert property (@(posedge i_clk) disable iff (!slices_out_of_reset)
        read_stage_r[s] |=> slot_read_r[s] ##2 rd_valid[s]);
    // the write and a read of the slot reach the slice in different cycles
    a_write_apart_from_read :
    assert property (@(posedge i_clk) disable iff (!slices_out_of_reset)
        !(slot_write_r[s] && slot_read_r[s]));
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    write_req_t shown_req_r;

    write_req_t held_req_seen_r;

    always_ff @(posedge i_clk) begin
      shown_req_r     <= i_wr_req[p];
      held_req_seen_r <= held_req_r[p];
    end

    a_granted_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        accept[p] |-> i_wr_ok[p] && eligible[p]);
    a_dropped_closed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) drop[p] |-> !i_wr_ok[p] && !accept[p]);
    a_answer_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_wr_grant[p] || o_wr_reject[p] |-> i_wr_valid[p] && i_wr_req[p].xfer == xfer_r[p]);
    a_answer_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_wr_grant[p] || o_wr_reject[p] |=> !o_wr_grant[p] && !o_wr_reject[p]);
    a_answer_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_wr_grant[p] && o_wr_reject[p]));
    a_port_holds :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        eligible[p] && !accept[p] && !drop[p] |=> i_wr_valid[p] && i_wr_req[p] == shown_req_r);
    // a granted word sits in its port register until the channel takes it, exactly once
    a_granted_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_wr_grant[p] |-> held_valid_r[p] && held_req_r[p] == shown_req_r);
    a_held_until_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        held_valid_r[p] && !take[p] |=> held_valid_r[p] && held_req_r[p] == held_req_seen_r);
    a_taken_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) take[p] |=> !held_valid_r[p]);
    a_taken_when_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) take[p] |-> held_valid_r[p]);
    a_accepted_apart_from_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        accept[p] && i_wr_req[p].data_en |-> !reading[slot_index(
        i_wr_req[p].xfer.slot
    )]);
  end

  a_one_read_a_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(reading));
  a_one_slice_word :
  assert property (@(posedge i_clk) disable iff (!slices_out_of_reset) $onehot0(rd_valid));
  a_slice_word_to_bus :
  assert property (@(posedge i_clk) disable iff (int'(settle_r) != READ_STAGES)
      (|rd_valid) == (cal_stage_r[READ_STAGES-5] || load_stage_r[READ_STAGES-5]));
  a_one_client_on_bus :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_cal_rd_data_valid && o_load_rd_data_valid));
  a_cal_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cal_rd_valid |-> ##SOFT_READ_LATENCY o_cal_rd_data_valid);
  a_load_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_take |-> ##(SOFT_READ_LATENCY - 1) o_load_rd_data_valid);
  a_load_wait_for_cal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_valid_r && !load_take |-> cal_valid_r);
  a_load_skid_behind_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_skid_valid_r |-> load_valid_r);
  a_load_head_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && load_valid_r && !load_take |=> load_valid_r && $stable(
      load_req_r
  ));
  a_cal_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cal_rd_valid |-> int'(i_cal_rd_slot) < NUM_SLOTS);
  a_load_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_rd_valid |-> int'(i_load_rd_slot) < NUM_SLOTS);
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_load_rd_ready && !o_cal_rd_ready);
`endif

endmodule
