module ks_seq_formal
  import ks_pkg::*;
  import ks_seq_pkg::*;
#(
    parameter  int NUM_TAGS      = 2,
    parameter  int NUM_SLOTS     = 2,
    localparam int RECIPE_ADDR_W = RECIPE_W + 3
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_job_valid,
    input job_t         i_job,
    input logic         i_result_valid,
    input pass_result_t i_result,
    input logic         i_grant_valid,
    input die_grant_t   i_grant,
    input logic         i_done_valid,
    input flash_done_t  i_done,
    input logic         i_timeout_valid,
    input timeout_t     i_timeout,
    input logic         i_slot_grant_valid,
    input slot_grant_t  i_slot_grant,
    input logic         i_slot_req_ready,
    input logic         i_dispatch_ready,
    input logic         i_cpl_ready,
    input config_t      i_config
);

  // reset in the first cycle, free afterwards
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!i_rst_n);
  end

  // Data that steers no pass is held at zero and the weights, counts and thresholds are cut to two
  // bits, which still reaches every classification outcome and keeps the solver fast.
  job_t         job;
  pass_result_t result;
  die_grant_t   grant;
  flash_done_t  done;
  timeout_t     timeout;
  slot_grant_t  slot_grant;
  config_t      settings;
  class_t       die_class  [DIES];

  always_comb begin
    job                        = '0;
    job.tag                    = i_job.tag;
    job.code                   = i_job.code;
    job.version                = i_job.version;
    job.passes                 = i_job.passes;

    result                     = '0;
    result.tag                 = i_result.tag;
    result.converged           = i_result.converged;
    result.crc_ok              = i_result.crc_ok;
    result.host_error          = i_result.host_error;

    grant                      = i_grant;

    done                       = '0;
    done.tag                   = i_done.tag;
    done.replica               = i_done.replica;
    done.kind                  = i_done.kind;
    done.report                = i_done.report;
    done.fail                  = i_done.fail;
    done.packet                = i_done.packet;
    done.sweight               = sweight_t'(i_done.sweight[1:0]);
    done.zcount                = zcount_t'(i_done.zcount[1:0]);

    timeout                    = i_timeout;

    slot_grant                 = '0;
    slot_grant.tag             = i_slot_grant.tag;
    slot_grant.slot            = i_slot_grant.slot;

    settings                   = '0;
    settings.erased_threshold  = zcount_t'(i_config.erased_threshold[1:0]);
    settings.garbage_threshold = sweight_t'(i_config.garbage_threshold[1:0]);
    settings.weight_threshold1 = sweight_t'(i_config.weight_threshold1[1:0]);
    settings.weight_threshold2 = sweight_t'(i_config.weight_threshold2[1:0]);
    settings.weight_threshold3 = sweight_t'(i_config.weight_threshold3[1:0]);

    for (int d = 0; d < DIES; d++) die_class[d] = '0;
  end

  logic                              job_ready;
  logic                              result_ready;
  logic                              grant_ready;
  logic                              done_ready;
  logic                              timeout_ready;
  logic                              wait_valid;
  die_wait_t                         wait_data;
  logic          [              1:0] cmd_valid;
  flash_cmd_t    [              1:0] cmd;
  logic                              slot_req_valid;
  slot_request_t                     slot_req;
  logic                              dispatch_valid;
  decode_job_t                       dispatch;
  logic                              cpl_valid;
  completion_t                       cpl;
  logic                              slot_close_valid;
  slot_t                             slot_close_slot;
  logic                              slot_close_replica;
  logic                              slot_free_valid;
  slot_t                             slot_free_slot;
  logic                              recipe_rd_en;
  logic          [RECIPE_ADDR_W-1:0] recipe_rd_addr;
  logic                              miscorrection;

  ks_seq_engine #(
      .NUM_TAGS (NUM_TAGS),
      .NUM_SLOTS(NUM_SLOTS)
  ) engine (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_job_valid         (i_job_valid),
      .o_job_ready         (job_ready),
      .i_job               (job),
      .i_result_valid      (i_result_valid),
      .o_result_ready      (result_ready),
      .i_result            (result),
      .i_grant_valid       (i_grant_valid),
      .o_grant_ready       (grant_ready),
      .i_grant             (grant),
      .i_done_valid        (i_done_valid),
      .o_done_ready        (done_ready),
      .i_done              (done),
      .i_timeout_valid     (i_timeout_valid),
      .o_timeout_ready     (timeout_ready),
      .i_timeout           (timeout),
      .i_slot_grant_valid  (i_slot_grant_valid),
      .i_slot_grant        (slot_grant),
      .o_wait_valid        (wait_valid),
      .o_wait              (wait_data),
      .o_cmd_valid         (cmd_valid),
      .o_cmd               (cmd),
      .o_slot_req_valid    (slot_req_valid),
      .i_slot_req_ready    (i_slot_req_ready),
      .o_slot_req          (slot_req),
      .o_dispatch_valid    (dispatch_valid),
      .i_dispatch_ready    (i_dispatch_ready),
      .o_dispatch          (dispatch),
      .o_cpl_valid         (cpl_valid),
      .i_cpl_ready         (i_cpl_ready),
      .o_cpl               (cpl),
      .o_slot_close_valid  (slot_close_valid),
      .o_slot_close_slot   (slot_close_slot),
      .o_slot_close_replica(slot_close_replica),
      .o_slot_free_valid   (slot_free_valid),
      .o_slot_free_slot    (slot_free_slot),
      .o_recipe_rd_en      (recipe_rd_en),
      .o_recipe_rd_addr    (recipe_rd_addr),
      .i_recipe_rd_data    ('0),
      .i_die_class         (die_class),
      .i_config            (settings),
      .o_miscorrection     (miscorrection)
  );

  ks_seq_props #(
      .NUM_TAGS(NUM_TAGS)
  ) props (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .job_valid       (i_job_valid),
      .job_ready       (job_ready),
      .job             (job),
      .grant_valid     (i_grant_valid),
      .grant_ready     (grant_ready),
      .grant           (grant),
      .done_valid      (i_done_valid),
      .done_ready      (done_ready),
      .done            (done),
      .timeout_valid   (i_timeout_valid),
      .timeout_ready   (timeout_ready),
      .timeout         (timeout),
      .slot_grant_valid(i_slot_grant_valid),
      .slot_grant      (slot_grant),
      .result_valid    (i_result_valid),
      .result_ready    (result_ready),
      .result          (result),
      .wait_valid      (wait_valid),
      .wait_data       (wait_data),
      .cmd_valid       (cmd_valid),
      .cmd             (cmd),
      .slot_req_valid  (slot_req_valid),
      .slot_req_ready  (i_slot_req_ready),
      .slot_req        (slot_req),
      .dispatch_valid  (dispatch_valid),
      .dispatch_ready  (i_dispatch_ready),
      .dispatch        (dispatch),
      .cpl_valid       (cpl_valid),
      .cpl_ready       (i_cpl_ready),
      .cpl             (cpl)
  );

  // reachability within the bounded depth
  always_comb begin
    if (i_rst_n && !first_r) begin
      c_second_pass : cover (wait_valid && props.started_r[wait_data.tag[0]] == 4'd1);
      c_completion : cover (cpl_valid);
    end
  end

endmodule
