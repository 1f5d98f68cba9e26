module ks_tag_props
  import ks_pkg::*;
  import ks_front_pkg::*;
#(
    parameter  int NUM_TAGS      = 128,
    parameter  int RELEASE_BOUND = 2 * NUM_TAGS + 2,
    localparam int COUNT_W       = $clog2(NUM_TAGS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // table ports as the front end drives them
    input logic                    acquire,
    input tag_t                    acquire_tag,
    input code_id_t                acquire_code,
    input version_t                acquire_version,
    input tag_t                    lookup_tag,
    input logic                    lookup_busy,
    input logic                    release_valid,
    input tag_t                    release_tag,
    input code_id_t                release_code,
    input version_t                release_version,
    input logic     [ COUNT_W-1:0] busy_count,
    input logic     [NUM_TAGS-1:0] table_busy,

    // jobs out and completions back
    input logic job_valid,
    input logic job_ready,
    input tag_t job_tag,
    input logic cpl_valid,
    input logic cpl_ready,
    input tag_t cpl_tag,

    // completion ring and its write channels
    input logic              ring_enable,
    input logic              ring_halted,
    input logic              ring_reset,
    input ring_size_t        ring_size,
    input ring_index_t       ring_head,
    input ring_index_t       ring_tail,
    input logic              aw_valid,
    input logic              aw_ready,
    input logic              w_valid,
    input logic              w_ready,
    input logic              b_valid,
    input logic              b_ready,
    input logic        [1:0] b_resp
);

  localparam int INDEX_W = $clog2(NUM_TAGS);
  localparam int AGE_W = $clog2(RELEASE_BOUND + 1);

  function automatic logic in_range(input tag_t tag);
    return int'(tag) < NUM_TAGS;
  endfunction

  // reference state of every tag
  logic     [NUM_TAGS-1:0] busy_r;
  logic     [NUM_TAGS-1:0] running_r;
  logic     [NUM_TAGS-1:0] completed_r;
  code_id_t                code_r        [NUM_TAGS];
  version_t                version_r     [NUM_TAGS];
  logic     [   AGE_W-1:0] age_r         [NUM_TAGS];

  logic     [ INDEX_W-1:0] acquire_index;
  logic     [ INDEX_W-1:0] release_index;
  logic     [ INDEX_W-1:0] lookup_index;
  logic     [ INDEX_W-1:0] job_index;
  logic     [ INDEX_W-1:0] cpl_index;
  logic                    job_fire;
  logic                    cpl_fire;

  assign acquire_index = INDEX_W'(acquire_tag);
  assign release_index = INDEX_W'(release_tag);
  assign lookup_index  = INDEX_W'(lookup_tag);
  assign job_index     = INDEX_W'(job_tag);
  assign cpl_index     = INDEX_W'(cpl_tag);
  assign job_fire      = job_valid && job_ready;
  assign cpl_fire      = cpl_valid && cpl_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r      <= '0;
      running_r   <= '0;
      completed_r <= '0;
    end else begin
      if (acquire) busy_r[acquire_index] <= 1'b1;
      if (release_valid) begin
        busy_r[release_index]      <= 1'b0;
        completed_r[release_index] <= 1'b0;
      end
      if (job_fire) running_r[job_index] <= 1'b1;
      if (cpl_fire) begin
        running_r[cpl_index]   <= 1'b0;
        completed_r[cpl_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (acquire) begin
      code_r[acquire_index]    <= acquire_code;
      version_r[acquire_index] <= acquire_version;
    end
  end

  // Writes whose address and data have both been taken may be answered. A cycle is fair when the
  // ring can take an entry, both write channels are ready and any write in flight is answered
  // with OKAY. Only fair cycles age a completion waiting for its release, and the bound holds
  // until the first failed completion write, since retries may then fail again without end.
  logic [3:0] aw_count_r;
  logic [3:0] w_count_r;
  logic [3:0] b_count_r;
  logic [3:0] answerable;
  logic       write_failed_r;
  logic       room;
  logic       fair;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_count_r     <= '0;
      w_count_r      <= '0;
      b_count_r      <= '0;
      write_failed_r <= 1'b0;
    end else begin
      aw_count_r <= aw_count_r + 4'(aw_valid && aw_ready);
      w_count_r  <= w_count_r + 4'(w_valid && w_ready);
      b_count_r  <= b_count_r + 4'(b_valid && b_ready);
      if (b_valid && b_ready && b_resp != 2'b00) write_failed_r <= 1'b1;
    end
  end

  assign answerable = ((aw_count_r - b_count_r) < (w_count_r - b_count_r)) ?
      aw_count_r - b_count_r : w_count_r - b_count_r;
  assign room = ((ring_tail + 1'b1) & ring_mask(ring_size)) != (ring_head & ring_mask(ring_size));
  assign fair = ring_enable && !ring_halted && !ring_reset && room && aw_ready && w_ready &&
      (answerable == '0 || (b_valid && b_resp == 2'b00)) && !write_failed_r;

  for (genvar t = 0; t < NUM_TAGS; t++) begin : g_age
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !completed_r[t] || (release_valid && int'(release_index) == t)) begin
        age_r[t] <= '0;
      end else if (fair && age_r[t] != AGE_W'(RELEASE_BOUND)) begin
        age_r[t] <= age_r[t] + 1'b1;
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      m_cpl_running : assume (!cpl_fire || (in_range(cpl_tag) && running_r[cpl_index]));
      m_answer_expected : assume (!b_valid || answerable != '0);
      m_ring_size : assume (ring_size >= RING_LOG2_MIN && ring_size <= RING_LOG2_MAX);
      m_ring_reset_disabled : assume (!ring_reset || !ring_enable);

      a_acquire_free : assert (!acquire || (in_range(acquire_tag) && !busy_r[acquire_index]));
      a_release_busy : assert (!release_valid || (in_range(release_tag) && busy_r[release_index]));
      a_release_completed : assert (!release_valid || completed_r[release_index]);
      a_release_binding :
      assert (!release_valid || (release_code == code_r[release_index] &&
          release_version == version_r[release_index]));
      a_busy_count : assert (int'(busy_count) == $countones(busy_r));
      a_table_state : assert (table_busy == busy_r);
      a_lookup : assert (!in_range(lookup_tag) || lookup_busy == busy_r[lookup_index]);
      a_job_once :
      assert (!job_fire || (in_range(
          job_tag
      ) && busy_r[job_index] && !running_r[job_index] && !completed_r[job_index]));
    end
  end

`ifdef FORMAL_PROGRESS
  for (genvar t = 0; t < NUM_TAGS; t++) begin : g_release_bound
    always_comb begin
      if (i_rst_n) a_release_bound : assert (age_r[t] != AGE_W'(RELEASE_BOUND));
    end
  end
`endif
`else
  m_cpl_running :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) cpl_fire |-> in_range(
      cpl_tag
  ) && running_r[cpl_index]);
  m_answer_expected :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) b_valid |-> answerable != '0);
  m_ring_size :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      ring_size >= RING_LOG2_MIN && ring_size <= RING_LOG2_MAX);
  m_ring_reset_disabled :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) ring_reset |-> !ring_enable);

  a_acquire_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acquire |-> in_range(
      acquire_tag
  ) && !busy_r[acquire_index]);
  a_release_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) release_valid |-> in_range(
      release_tag
  ) && busy_r[release_index]);
  a_release_completed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_valid |-> completed_r[release_index]);
  a_release_binding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_valid |-> release_code == code_r[release_index]
      && release_version == version_r[release_index]);
  a_busy_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(busy_count) == $countones(busy_r));
  a_table_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) table_busy == busy_r);
  a_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_range(
      lookup_tag
  ) |-> lookup_busy == busy_r[lookup_index]);
  a_job_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_fire |-> in_range(
      job_tag
  ) && busy_r[job_index] && !running_r[job_index] && !completed_r[job_index]);

  for (genvar t = 0; t < NUM_TAGS; t++) begin : g_release_bound
    a_release_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) age_r[t] != AGE_W'(RELEASE_BOUND));
  end
`endif

endmodule
