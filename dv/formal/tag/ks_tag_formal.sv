module ks_tag_formal
  import ks_pkg::*;
  import ks_front_pkg::*;
#(
    parameter int NUM_TAGS = 4
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_desc_valid,
    input descriptor_t               i_desc,
    input logic                      i_code_current_valid  [NUM_CODES],
    input version_t                  i_code_current_version[NUM_CODES],
    input logic        [RECIPES-1:0] i_recipe_valid,
    input iter_t                     i_iter_default,
    input iter_t                     i_iter_max,
    input logic                      i_job_ready,
    input logic                      i_cpl_valid,
    input completion_t               i_cpl,
    input logic                      i_enable,
    input logic        [       63:5] i_base,
    input ring_size_t                i_size,
    input ring_index_t               i_head,
    input logic                      i_ring_reset,
    input logic                      i_resume,
    input logic                      i_wr_addr_ready,
    input logic                      i_wr_data_ready,
    input logic                      i_wr_resp_valid,
    input logic        [        1:0] i_wr_resp
);

  localparam int BUSY_COUNT_W = $clog2(NUM_TAGS + 1);

  // reset in the first cycle, free afterwards
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!i_rst_n);
  end

`ifdef FORMAL_PROGRESS
  // Fields that steer no tag are held constant in the progress check to keep it short.
  always_comb begin
    assume (i_desc.passes == 8'd1 && i_desc.recipe == '0 && i_desc.iterations == '0);
    assume (i_desc.locator_a == '0 && i_desc.locator_b == locator_t
'{channel: 8'd1, default: '0}
    && i_desc.dest == '0);
    assume (i_cpl.status == STATUS_CORRECTED && i_cpl.passes == '0 && i_cpl.iterations == '0);
    assume (i_cpl.excluded == '0 && i_cpl.flags == '0);
    assume (i_cpl.sweight_a == '0 && i_cpl.sweight_b == '0);
    assume (i_cpl.zcount_a == '0 && i_cpl.zcount_b == '0);
    assume (i_base == '0 && i_recipe_valid == '1);
  end
`endif

  // the check, the table and the completion posting, wired as in the front end
  logic                           desc_ready;
  tag_t                           lookup_tag;
  logic                           lookup_busy;
  logic                           acquire;
  code_id_t                       acquire_code;
  version_t                       acquire_version;
  logic                           job_valid;
  job_t                           job;
  logic                           bind_valid;
  code_id_t                       bind_code;
  version_t                       bind_version;
  logic                           reject_valid;
  logic                           reject_ready;
  record_t                        reject;
  logic                           accepted;
  logic                           check_busy;
  logic                           release_valid;
  tag_t                           release_tag;
  code_id_t                       release_code;
  version_t                       release_version;
  logic        [BUSY_COUNT_W-1:0] busy_count;
  logic                           cpl_ready;
  logic                           code_release_valid;
  code_id_t                       code_release_code;
  version_t                       code_release_version;
  ring_index_t                    tail;
  logic                           phase;
  logic                           halted;
  logic                           written;
  logic                           post_error;
  logic                           post_busy;
  logic                           wr_addr_valid;
  axi_addr_t                      wr_addr;
  logic                           wr_data_valid;
  axi_wdata_t                     wr_data;
  logic                           wr_resp_ready;

  ks_front_check #(
      .NUM_TAGS(NUM_TAGS)
  ) check (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_desc_valid          (i_desc_valid),
      .o_desc_ready          (desc_ready),
      .i_desc                (i_desc),
      .o_lookup_tag          (lookup_tag),
      .i_lookup_busy         (lookup_busy),
      .o_acquire_valid       (acquire),
      .o_acquire_code        (acquire_code),
      .o_acquire_version     (acquire_version),
      .i_code_current_valid  (i_code_current_valid),
      .i_code_current_version(i_code_current_version),
      .i_recipe_valid        (i_recipe_valid),
      .i_iter_default        (i_iter_default),
      .i_iter_max            (i_iter_max),
      .o_job_valid           (job_valid),
      .i_job_ready           (i_job_ready),
      .o_job                 (job),
      .o_bind_valid          (bind_valid),
      .o_bind_code           (bind_code),
      .o_bind_version        (bind_version),
      .o_reject_valid        (reject_valid),
      .i_reject_ready        (reject_ready),
      .o_reject              (reject),
      .o_accepted            (accepted),
      .o_busy                (check_busy)
  );

  ks_tag_table #(
      .NUM_TAGS(NUM_TAGS)
  ) tags (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_lookup_tag     (lookup_tag),
      .o_lookup_busy    (lookup_busy),
      .i_acquire_valid  (acquire),
      .i_acquire_tag    (lookup_tag),
      .i_acquire_code   (acquire_code),
      .i_acquire_version(acquire_version),
      .i_release_valid  (release_valid),
      .i_release_tag    (release_tag),
      .o_release_code   (release_code),
      .o_release_version(release_version),
      .o_busy_count     (busy_count)
  );

  ks_front_post #(
      .NUM_TAGS(NUM_TAGS)
  ) posting (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_cpl_valid           (i_cpl_valid),
      .o_cpl_ready           (cpl_ready),
      .i_cpl                 (i_cpl),
      .i_reject_valid        (reject_valid),
      .o_reject_ready        (reject_ready),
      .i_reject              (reject),
      .o_release_valid       (release_valid),
      .o_release_tag         (release_tag),
      .i_release_code        (release_code),
      .i_release_version     (release_version),
      .o_code_release_valid  (code_release_valid),
      .o_code_release_code   (code_release_code),
      .o_code_release_version(code_release_version),
      .i_enable              (i_enable),
      .i_base                (i_base),
      .i_size                (i_size),
      .i_head                (i_head),
      .i_ring_reset          (i_ring_reset),
      .i_resume              (i_resume),
      .o_tail                (tail),
      .o_phase               (phase),
      .o_halted              (halted),
      .o_written             (written),
      .o_error               (post_error),
      .o_busy                (post_busy),
      .o_wr_addr_valid       (wr_addr_valid),
      .i_wr_addr_ready       (i_wr_addr_ready),
      .o_wr_addr             (wr_addr),
      .o_wr_data_valid       (wr_data_valid),
      .i_wr_data_ready       (i_wr_data_ready),
      .o_wr_data             (wr_data),
      .i_wr_resp_valid       (i_wr_resp_valid),
      .o_wr_resp_ready       (wr_resp_ready),
      .i_wr_resp             (i_wr_resp)
  );

  ks_tag_props #(
      .NUM_TAGS(NUM_TAGS)
  ) props (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .acquire        (acquire),
      .acquire_tag    (lookup_tag),
      .acquire_code   (acquire_code),
      .acquire_version(acquire_version),
      .lookup_tag     (lookup_tag),
      .lookup_busy    (lookup_busy),
      .release_valid  (release_valid),
      .release_tag    (release_tag),
      .release_code   (release_code),
      .release_version(release_version),
      .busy_count     (busy_count),
      .table_busy     (tags.busy_r),
      .job_valid      (job_valid),
      .job_ready      (i_job_ready),
      .job_tag        (job.tag),
      .cpl_valid      (i_cpl_valid),
      .cpl_ready      (cpl_ready),
      .cpl_tag        (i_cpl.tag),
      .ring_enable    (i_enable),
      .ring_halted    (halted),
      .ring_reset     (i_ring_reset),
      .ring_size      (i_size),
      .ring_head      (i_head),
      .ring_tail      (tail),
      .aw_valid       (wr_addr_valid),
      .aw_ready       (i_wr_addr_ready),
      .w_valid        (wr_data_valid),
      .w_ready        (i_wr_data_ready),
      .b_valid        (i_wr_resp_valid),
      .b_ready        (wr_resp_ready),
      .b_resp         (i_wr_resp)
  );

  // Proof helpers: every busy tag is in exactly one place (the job slice, the sequencer or the
  // completion queue), and the queue holds each completed tag once.
  localparam int POINTER_W = $clog2(NUM_TAGS);

  logic        [NUM_TAGS-1:0] in_slice;
  logic        [NUM_TAGS-1:0] queued;
  logic        [NUM_TAGS-1:0] queued_twice;
  job_t                       slice_out;
  job_t                       slice_skid;
  completion_t                queue_entry    [NUM_TAGS];
  tag_t                       slice_out_tag;
  tag_t                       slice_skid_tag;
  tag_t                       queue_tag      [NUM_TAGS];
  logic                       queue_listed   [NUM_TAGS];

  assign slice_out      = job_t'(check.job_slice.out_data_r);
  assign slice_skid     = job_t'(check.job_slice.skid_data_r);
  assign slice_out_tag  = slice_out.tag;
  assign slice_skid_tag = slice_skid.tag;

  always_comb begin
    in_slice = '0;
    if (check.job_slice.out_valid_r) in_slice[POINTER_W'(slice_out_tag)] = 1'b1;
    if (check.job_slice.skid_valid_r) in_slice[POINTER_W'(slice_skid_tag)] = 1'b1;

    queued = '0;
    queued_twice = '0;
    for (int i = 0; i < NUM_TAGS; i++) begin
      queue_entry[i] = completion_t'(posting.queue.g_flops.entries[POINTER_W'(
          posting.queue.g_flops.rd_ptr_r + POINTER_W'(i))]);
      queue_tag[i] = queue_entry[i].tag;
      queue_listed[i] = i < int'(posting.queue.count_r);
      if (queue_listed[i]) begin
        if (queued[POINTER_W'(queue_tag[i])]) queued_twice[POINTER_W'(queue_tag[i])] = 1'b1;
        queued[POINTER_W'(queue_tag[i])] = 1'b1;
      end
    end
  end

  always_comb begin
    if (i_rst_n && !first_r) begin
      h_queue_pointers :
      assert (posting.queue.g_flops.wr_ptr_r == POINTER_W'(
          posting.queue.g_flops.rd_ptr_r + POINTER_W'(posting.queue.count_r)));
      h_queue_count : assert (int'(posting.queue.count_r) == $countones(props.completed_r));
      h_queue_once : assert (queued_twice == '0);
      h_queue_completed : assert (queued == props.completed_r);
      h_tag_range_fault :
      assert (!check.held_r || check.fault_r.tag_range == (int'(check.desc_r.tag) >= NUM_TAGS));
      h_skid_behind_out : assert (!check.job_slice.skid_valid_r || check.job_slice.out_valid_r);
      h_slice_in_range :
      assert ((!check.job_slice.out_valid_r || int'(slice_out_tag) < NUM_TAGS)
          && (!check.job_slice.skid_valid_r || int'(slice_skid_tag) < NUM_TAGS));
      h_slice_distinct : assert (!check.job_slice.skid_valid_r || slice_out_tag != slice_skid_tag);
      h_one_place :
      assert (
          (in_slice & props.running_r) == '0 && (in_slice & props.completed_r) == '0 &&
          (props.running_r & props.completed_r) == '0 &&
          (in_slice | props.running_r | props.completed_r) == props.busy_r);
    end
  end

  for (genvar i = 0; i < NUM_TAGS; i++) begin : g_queue
    always_comb begin
      if (i_rst_n && !first_r) begin
        h_queue_in_range : assert (!queue_listed[i] || int'(queue_tag[i]) < NUM_TAGS);
        h_binding :
        assert (!props.busy_r[i] || (tags.code_r[i] == props.code_r[i] &&
            tags.version_r[i] == props.version_r[i]));
      end
    end
  end

`ifdef FORMAL_PROGRESS
  // Progress helpers. Until a write fails there is no retry and no halt. Each tag in the queue
  // needs its own post and those of the entries and the rejection ahead of it. A fair cycle either
  // posts or clears a stall (a full skid register or a full sent queue), and a stall arises only
  // with a post, so twice the posts left plus one for a stall only falls in fair cycles.
  localparam int SENT_W = $clog2(4 + 1);

  logic [SENT_W-1:0] aw_pending;
  logic [SENT_W-1:0] w_pending;
  logic              stalled;
  int                position   [NUM_TAGS];
  int                posts_left [NUM_TAGS];

  assign aw_pending = SENT_W'(posting.aw_slice.out_valid_r) + SENT_W'(posting.aw_slice.skid_valid_r);
  assign w_pending = SENT_W'(posting.w_slice.out_valid_r) + SENT_W'(posting.w_slice.skid_valid_r);
  assign stalled = posting.aw_slice.skid_valid_r || posting.w_slice.skid_valid_r ||
      posting.sent.count_r == SENT_W'(4);

  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      position[t] = 0;
      for (int i = 0; i < NUM_TAGS; i++) begin
        if (queue_listed[i] && int'(queue_tag[i]) == t) position[t] = i;
      end
      posts_left[t] = position[t] + 1 +
          int'(posting.reject_valid_r && int'(posting.ahead_r) <= position[t]);
    end
  end

  always_comb begin
    if (i_rst_n && !first_r) begin
      h_held : assert (int'(posting.sent.count_r) + int'(posting.retries.count_r) <= 4);
      h_no_retry :
      assert (props.write_failed_r || (posting.retries.count_r == '0 && !posting.halted_r));
      h_skids :
      assert ((!posting.aw_slice.skid_valid_r || posting.aw_slice.out_valid_r) &&
          (!posting.w_slice.skid_valid_r || posting.w_slice.out_valid_r));
      h_aw_answerable :
      assert (4'(props.aw_count_r - props.b_count_r) == 4'(posting.sent.count_r - aw_pending));
      h_w_answerable :
      assert (4'(props.w_count_r - props.b_count_r) == 4'(posting.sent.count_r - w_pending));
      h_pending_sent :
      assert (aw_pending <= posting.sent.count_r && w_pending <= posting.sent.count_r);
      h_reject_behind :
      assert (!posting.reject_valid_r || int'(posting.ahead_r) <= int'(posting.queue.count_r));
    end
  end

  for (genvar t = 0; t < NUM_TAGS; t++) begin : g_potential
    always_comb begin
      if (i_rst_n && !first_r && props.completed_r[t] && !props.write_failed_r) begin
        h_potential :
        assert (int'(props.age_r[t]) + 2 * posts_left[t] + int'(stalled) <= 2 * NUM_TAGS + 3);
      end
    end
  end
`endif

  // reachability
  always_comb begin
    if (i_rst_n) begin
      c_all_busy : cover (busy_count == BUSY_COUNT_W'(NUM_TAGS));
      c_release : cover (release_valid);
      c_swap : cover (acquire && release_valid);
      c_long_wait : cover (props.age_r[0] == 4'd2);
    end
  end

endmodule
