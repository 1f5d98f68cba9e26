module ks_seq
  import ks_pkg::*;
  import ks_seq_pkg::*;
#(
    parameter int NUM_TAGS      = 128,
    parameter int NUM_SLOTS     = 16,
    parameter int FLASH_CREDITS = 32
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_job_valid,
    output logic                         o_job_ready,
    input  job_t                         i_job,
    output logic                         o_cpl_valid,
    input  logic                         i_cpl_ready,
    output completion_t                  o_cpl,
    output logic                         o_freq_valid,
    input  logic                         i_freq_ready,
    output logic                         o_freq_kind,
    output logic           [       23:0] o_freq_id,
    output logic           [        7:0] o_freq_channel,
    output logic           [        7:0] o_freq_die,
    output logic           [       15:0] o_freq_block,
    output logic           [       15:0] o_freq_page,
    output logic           [       23:0] o_freq_offsets,
    output logic           [       15:0] o_freq_xfer,
    input  logic                         i_fcredit,
    input  logic                         i_fresp_valid,
    output logic                         o_fresp_ready,
    input  logic           [       23:0] i_fresp_id,
    input  logic           [        1:0] i_fresp_status,
    output logic                         o_slot_req_valid,
    input  logic                         i_slot_req_ready,
    output slot_request_t                o_slot_req,
    input  logic                         i_slot_grant_valid,
    input  slot_grant_t                  i_slot_grant,
    output logic                         o_slot_close_valid,
    output slot_t                        o_slot_close_slot,
    output logic                         o_slot_close_replica,
    output logic                         o_slot_free_valid,
    output slot_t                        o_slot_free_slot,
    input  logic                         i_report_valid,
    output logic                         o_report_ready,
    input  ingest_report_t               i_report,
    output logic                         o_dispatch_valid,
    input  logic                         i_dispatch_ready,
    output decode_job_t                  o_dispatch,
    input  logic                         i_result_valid,
    output logic                         o_result_ready,
    input  pass_result_t                 i_result,
    input  config_t                      i_config,
    input  logic                         i_track_valid,
    input  track_change_t                i_track_change,
    input  csr_req_t                     i_csr_req,
    output csr_rsp_t                     o_csr_rsp,
    output logic           [RECIPES-1:0] o_recipe_valid
);

  localparam int CREDIT_W = $clog2(FLASH_CREDITS + 1);
  localparam int RECIPE_ADDR_W = RECIPE_W + 3;

  logic                            wait_valid;
  die_wait_t                       wait_data;
  logic                            grant_valid;
  logic                            grant_ready;
  die_grant_t                      grant;
  logic        [              1:0] cmd_valid;
  flash_cmd_t  [              1:0] cmd;
  logic                            done_valid;
  logic                            done_ready;
  flash_done_t                     done;
  logic                            timeout_valid;
  logic                            timeout_ready;
  timeout_t                        timeout;
  logic        [         DIES-1:0] release_dies;
  logic        [         DIES-1:0] blocked;
  logic        [         DIES-1:0] owned;
  logic                            recipe_rd_en;
  logic        [RECIPE_ADDR_W-1:0] recipe_rd_addr;
  recipe_entry_t                   recipe_rd_data;
  class_t                          die_class      [DIES];
  logic                            track_valid_r;
  track_change_t                   track_change_r;
  offset_t                         tracked        [DIE_CLASSES];
  logic                            track_enable;
  logic                            unblock_valid;
  die_t                            unblock_die;
  logic                            unblock_done;
  logic        [     CREDIT_W-1:0] credits;
  logic                            late;
  logic                            expired;
  logic                            miscorrection;

  // tracked offset changes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) track_valid_r <= 1'b0;
    else track_valid_r <= i_track_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_track_valid) track_change_r <= i_track_change;
  end

  ks_seq_engine #(
      .NUM_TAGS (NUM_TAGS),
      .NUM_SLOTS(NUM_SLOTS)
  ) engine (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_job_valid         (i_job_valid),
      .o_job_ready         (o_job_ready),
      .i_job               (i_job),
      .i_result_valid      (i_result_valid),
      .o_result_ready      (o_result_ready),
      .i_result            (i_result),
      .i_grant_valid       (grant_valid),
      .o_grant_ready       (grant_ready),
      .i_grant             (grant),
      .i_done_valid        (done_valid),
      .o_done_ready        (done_ready),
      .i_done              (done),
      .i_timeout_valid     (timeout_valid),
      .o_timeout_ready     (timeout_ready),
      .i_timeout           (timeout),
      .i_slot_grant_valid  (i_slot_grant_valid),
      .i_slot_grant        (i_slot_grant),
      .o_wait_valid        (wait_valid),
      .o_wait              (wait_data),
      .o_cmd_valid         (cmd_valid),
      .o_cmd               (cmd),
      .o_slot_req_valid    (o_slot_req_valid),
      .i_slot_req_ready    (i_slot_req_ready),
      .o_slot_req          (o_slot_req),
      .o_dispatch_valid    (o_dispatch_valid),
      .i_dispatch_ready    (i_dispatch_ready),
      .o_dispatch          (o_dispatch),
      .o_cpl_valid         (o_cpl_valid),
      .i_cpl_ready         (i_cpl_ready),
      .o_cpl               (o_cpl),
      .o_slot_close_valid  (o_slot_close_valid),
      .o_slot_close_slot   (o_slot_close_slot),
      .o_slot_close_replica(o_slot_close_replica),
      .o_slot_free_valid   (o_slot_free_valid),
      .o_slot_free_slot    (o_slot_free_slot),
      .o_recipe_rd_en      (recipe_rd_en),
      .o_recipe_rd_addr    (recipe_rd_addr),
      .i_recipe_rd_data    (recipe_rd_data),
      .i_die_class         (die_class),
      .i_tracked           (tracked),
      .i_track_enable      (track_enable),
      .i_config            (i_config),
      .o_miscorrection     (miscorrection)
  );

  ks_seq_dies #(
      .NUM_TAGS(NUM_TAGS)
  ) dies (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_wait_valid (wait_valid),
      .i_wait       (wait_data),
      .o_grant_valid(grant_valid),
      .i_grant_ready(grant_ready),
      .o_grant      (grant),
      .i_release    (release_dies),
      .i_blocked    (blocked),
      .o_owned      (owned)
  );

  ks_flash_port #(
      .NUM_TAGS     (NUM_TAGS),
      .FLASH_CREDITS(FLASH_CREDITS)
  ) flash_port (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cmd_valid     (cmd_valid),
      .i_cmd           (cmd),
      .o_freq_valid    (o_freq_valid),
      .i_freq_ready    (i_freq_ready),
      .o_freq_kind     (o_freq_kind),
      .o_freq_id       (o_freq_id),
      .o_freq_channel  (o_freq_channel),
      .o_freq_die      (o_freq_die),
      .o_freq_block    (o_freq_block),
      .o_freq_page     (o_freq_page),
      .o_freq_offsets  (o_freq_offsets),
      .o_freq_xfer     (o_freq_xfer),
      .i_fcredit       (i_fcredit),
      .i_fresp_valid   (i_fresp_valid),
      .o_fresp_ready   (o_fresp_ready),
      .i_fresp_id      (i_fresp_id),
      .i_fresp_status  (i_fresp_status),
      .i_report_valid  (i_report_valid),
      .o_report_ready  (o_report_ready),
      .i_report        (i_report),
      .o_done_valid    (done_valid),
      .i_done_ready    (done_ready),
      .o_done          (done),
      .o_timeout_valid (timeout_valid),
      .i_timeout_ready (timeout_ready),
      .o_timeout       (timeout),
      .o_release       (release_dies),
      .o_blocked       (blocked),
      .i_timeout_cycles(i_config.timeout),
      .i_unblock_valid (unblock_valid),
      .i_unblock_die   (unblock_die),
      .o_unblock_done  (unblock_done),
      .o_credits       (credits),
      .o_late          (late),
      .o_expired       (expired)
  );

  ks_seq_regs #(
      .FLASH_CREDITS(FLASH_CREDITS)
  ) regs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_csr_req       (i_csr_req),
      .o_csr_rsp       (o_csr_rsp),
      .o_recipe_valid  (o_recipe_valid),
      .i_recipe_rd_en  (recipe_rd_en),
      .i_recipe_rd_addr(recipe_rd_addr),
      .o_recipe_rd_data(recipe_rd_data),
      .o_die_class     (die_class),
      .i_track_valid   (track_valid_r),
      .i_track_change  (track_change_r),
      .o_tracked       (tracked),
      .o_track_enable  (track_enable),
      .o_unblock_valid (unblock_valid),
      .o_unblock_die   (unblock_die),
      .i_unblock_done  (unblock_done),
      .i_credits       (credits),
      .i_late          (late),
      .i_expired       (expired),
      .i_miscorrection (miscorrection),
      .i_blocked       (blocked)
  );

`ifndef SYNTHESIS
  // a die with a request on the flash side is owned by the pass that issued it
  a_request_die_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_freq_valid |-> owned[die_t'({
    o_freq_channel[3:0], o_freq_die[2:0]
  })]);
  a_owned_not_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (owned & blocked) == '0);

  // the prepare stage of a pass start samples the mirror in the cycle it changes
  c_mirror_update_at_issue :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      track_valid_r && engine.s2_valid_r && engine.s2_event_r.kind == EVENT_DIES);
`endif

endmodule
