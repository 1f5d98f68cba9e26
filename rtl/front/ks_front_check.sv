module ks_front_check
  import ks_pkg::*;
  import ks_front_pkg::*;
#(
    parameter int NUM_TAGS = 128
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_desc_valid,
    output logic                      o_desc_ready,
    input  descriptor_t               i_desc,
    output tag_t                      o_lookup_tag,
    input  logic                      i_lookup_busy,
    output logic                      o_acquire_valid,
    output code_id_t                  o_acquire_code,
    output version_t                  o_acquire_version,
    input  logic                      i_code_current_valid  [NUM_CODES],
    input  version_t                  i_code_current_version[NUM_CODES],
    input  logic        [RECIPES-1:0] i_recipe_valid,
    input  iter_t                     i_iter_default,
    input  iter_t                     i_iter_max,
    output logic                      o_job_valid,
    input  logic                      i_job_ready,
    output job_t                      o_job,
    output logic                      o_bind_valid,
    output code_id_t                  o_bind_code,
    output version_t                  o_bind_version,
    output logic                      o_reject_valid,
    input  logic                      i_reject_ready,
    output record_t                   o_reject,
    output logic                      o_accepted,
    output logic                      o_busy
);

  localparam logic [7:0] CHANNEL_MAX = 8'(CHANNELS - 1);
  localparam logic [7:0] DIE_MAX = 8'(DIES_PER_CHANNEL - 1);
  localparam logic [15:0] TAG_LIMIT = 16'(NUM_TAGS);
  localparam logic [7:0] CODE_LIMIT = 8'(NUM_CODES);
  localparam logic [7:0] PASSES_MAX = 8'(MAX_PASSES);
  localparam logic [7:0] RECIPE_LIMIT = 8'(RECIPES);
  localparam int DEST_ALIGN_W = $clog2(HOST_DATA_W / 8);

  typedef struct packed {
    logic tag_range;
    logic code_range;
    logic passes;
    logic recipe_range;
    logic locator;
    logic same_channel;
    logic dest_align;
  } fault_t;

  logic              held_r;
  descriptor_t       desc_r;
  fault_t            fault_r;
  fault_t            fault;
  code_id_t          code;
  logic              code_ok;
  logic              recipe_ok;
  cause_t            cause;
  logic              accept;
  logic              reject;
  logic              job_in_ready;
  logic        [7:0] requested;
  iter_t             budget;
  job_t              job;
  logic              bind_valid_r;
  code_id_t          bind_code_r;
  version_t          bind_version_r;

  function automatic logic locator_bad(input logic [7:0] channel, input logic [7:0] die);
    return channel > CHANNEL_MAX || die > DIE_MAX;
  endfunction

  // checks that need only the descriptor
  always_comb begin
    fault.tag_range = i_desc.tag >= TAG_LIMIT;
    fault.code_range = i_desc.code >= CODE_LIMIT;
    fault.passes = i_desc.passes == 8'd0 || i_desc.passes > PASSES_MAX;
    fault.recipe_range = i_desc.recipe >= RECIPE_LIMIT;
    fault.locator = locator_bad(i_desc.locator_a.channel, i_desc.locator_a.die) ||
        locator_bad(i_desc.locator_b.channel, i_desc.locator_b.die);
    fault.same_channel = i_desc.locator_a.channel == i_desc.locator_b.channel;
    fault.dest_align = i_desc.dest[DEST_ALIGN_W-1:0] != '0;
  end

  // Checks against tag, code and recipe state are made in the cycle the descriptor leaves, so an
  // accept or a commit in the cycle before is always seen.
  assign code = code_id_t'(desc_r.code);
  assign o_lookup_tag = tag_t'(desc_r.tag);
  assign code_ok = !fault_r.code_range && i_code_current_valid[code];
  assign recipe_ok = !fault_r.recipe_range && i_recipe_valid[desc_r.recipe[RECIPE_W-1:0]];

  always_comb begin
    if (fault_r.tag_range) cause = CAUSE_TAG_RANGE;
    else if (i_lookup_busy) cause = CAUSE_TAG_BUSY;
    else if (!code_ok) cause = CAUSE_CODE;
    else if (fault_r.passes) cause = CAUSE_PASSES;
    else if (!recipe_ok) cause = CAUSE_RECIPE;
    else if (fault_r.locator) cause = CAUSE_LOCATOR;
    else if (fault_r.same_channel) cause = CAUSE_SAME_CHANNEL;
    else if (fault_r.dest_align) cause = CAUSE_DEST_ALIGN;
    else cause = CAUSE_NONE;
  end

  assign accept = held_r && cause == CAUSE_NONE && job_in_ready;
  assign reject = held_r && cause != CAUSE_NONE && i_reject_ready;
  assign o_desc_ready = !held_r || accept || reject;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) held_r <= 1'b0;
    else if (o_desc_ready) held_r <= i_desc_valid;
  end

  always_ff @(posedge i_clk) begin
    if (o_desc_ready && i_desc_valid) begin
      desc_r  <= i_desc;
      fault_r <= fault;
    end
  end

  // accepted job
  assign requested = desc_r.iterations == 8'd0 ? 8'(i_iter_default) : desc_r.iterations;
  assign budget = requested > 8'(i_iter_max) ? i_iter_max : iter_t'(requested);

  assign job = '{
          tag: tag_t'(desc_r.tag),
          code: code,
          version: i_code_current_version[code],
          locator_a: desc_r.locator_a,
          locator_b: desc_r.locator_b,
          recipe: desc_r.recipe[RECIPE_W-1:0],
          passes: desc_r.passes[PASS_W-1:0],
          budget: budget,
          dest: desc_r.dest
      };

  ks_skid #(
      .WIDTH($bits(job_t))
  ) job_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(accept),
      .o_ready(job_in_ready),
      .i_data (job),
      .o_valid(o_job_valid),
      .i_ready(i_job_ready),
      .o_data (o_job)
  );

  assign o_acquire_valid = accept;
  assign o_acquire_code = code;
  assign o_acquire_version = i_code_current_version[code];
  assign o_accepted = accept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) bind_valid_r <= 1'b0;
    else bind_valid_r <= accept;
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      bind_code_r    <= code;
      bind_version_r <= i_code_current_version[code];
    end
  end

  assign o_bind_valid = bind_valid_r && i_rst_n;
  assign o_bind_code = bind_code_r;
  assign o_bind_version = bind_version_r;

  // A descriptor waiting for room is checked again every cycle, so the rejection is a pulse in the
  // cycle it is taken.
  assign o_reject_valid = reject && i_rst_n;
  assign o_reject = '{
          tag: desc_r.tag,
          status: STATUS_REJECTED,
          cause: cause,
          passes: '0,
          iterations: '0,
          excluded: '0,
          sweight_a: '0,
          sweight_b: '0,
          flags: '0,
          zcount_a: '0,
          zcount_b: '0
      };

  assign o_busy = held_r || o_job_valid;

`ifndef SYNTHESIS
  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(accept && reject));
  a_bind_after_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bind_valid |-> $past(accept));
  a_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> budget != '0 && budget <= i_iter_max);
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_job_valid && !o_reject_valid && !o_bind_valid);
`endif

endmodule
