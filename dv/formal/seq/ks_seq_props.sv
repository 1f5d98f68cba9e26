module ks_seq_props
  import ks_pkg::*;
  import ks_seq_pkg::*;
#(
    parameter int NUM_TAGS = 128
) (
    input logic i_clk,
    input logic i_rst_n,

    // events in
    input logic         job_valid,
    input logic         job_ready,
    input job_t         job,
    input logic         grant_valid,
    input logic         grant_ready,
    input die_grant_t   grant,
    input logic         done_valid,
    input logic         done_ready,
    input flash_done_t  done,
    input logic         timeout_valid,
    input logic         timeout_ready,
    input timeout_t     timeout,
    input logic         slot_grant_valid,
    input slot_grant_t  slot_grant,
    input logic         result_valid,
    input logic         result_ready,
    input pass_result_t result,

    // requests and completions out
    input logic                wait_valid,
    input die_wait_t           wait_data,
    input logic          [1:0] cmd_valid,
    input flash_cmd_t    [1:0] cmd,
    input logic                slot_req_valid,
    input logic                slot_req_ready,
    input slot_request_t       slot_req,
    input logic                dispatch_valid,
    input logic                dispatch_ready,
    input decode_job_t         dispatch,
    input logic                cpl_valid,
    input logic                cpl_ready,
    input completion_t         cpl
);

  localparam int INDEX_W = $clog2(NUM_TAGS);

  typedef logic [INDEX_W-1:0] index_t;

  function automatic logic in_range(input tag_t tag);
    return int'(tag) < NUM_TAGS;
  endfunction

  // Every job in flight and what it waits for outside the engine: the die scheduler, the flash
  // port (sense and transfer per replica), the slot allocator and the decode.
  logic [NUM_TAGS-1:0] active_r;
  logic [  PASS_W-1:0] passes_r      [NUM_TAGS];
  logic [  PASS_W-1:0] started_r     [NUM_TAGS];
  logic [NUM_TAGS-1:0] waiting_r;
  logic [         1:0] sensing_r     [NUM_TAGS];
  logic [         1:0] moving_r      [NUM_TAGS];
  logic [NUM_TAGS-1:0] slot_due_r;
  logic [NUM_TAGS-1:0] decoding_r;
  logic [NUM_TAGS-1:0] outstanding;

  logic                job_fire;
  logic                grant_fire;
  logic                done_fire;
  logic                timeout_fire;
  logic                slot_req_fire;
  logic                dispatch_fire;
  logic                result_fire;
  logic                cpl_fire;

  assign job_fire      = job_valid && job_ready;
  assign grant_fire    = grant_valid && grant_ready;
  assign done_fire     = done_valid && done_ready;
  assign timeout_fire  = timeout_valid && timeout_ready;
  assign slot_req_fire = slot_req_valid && slot_req_ready;
  assign dispatch_fire = dispatch_valid && dispatch_ready;
  assign result_fire   = result_valid && result_ready;
  assign cpl_fire      = cpl_valid && cpl_ready;

  function automatic logic pending(input logic [1:0] sensing, input logic [1:0] moving,
                                   input req_kind_e kind, input logic replica);
    return kind == KIND_SENSE ? sensing[replica] : moving[replica];
  endfunction

  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      outstanding[t] = waiting_r[t] || sensing_r[t] != '0 || moving_r[t] != '0 ||
          slot_due_r[t] || decoding_r[t];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r   <= '0;
      waiting_r  <= '0;
      slot_due_r <= '0;
      decoding_r <= '0;
      for (int t = 0; t < NUM_TAGS; t++) begin
        sensing_r[t] <= '0;
        moving_r[t]  <= '0;
      end
    end else begin
      if (job_fire) begin
        active_r[index_t'(job.tag)]  <= 1'b1;
        passes_r[index_t'(job.tag)]  <= job.passes;
        started_r[index_t'(job.tag)] <= '0;
      end
      if (wait_valid) begin
        waiting_r[index_t'(wait_data.tag)] <= 1'b1;
        started_r[index_t'(wait_data.tag)] <= started_r[index_t'(wait_data.tag)] + 1'b1;
      end
      if (grant_fire) waiting_r[index_t'(grant.tag)] <= 1'b0;
      for (int r = 0; r < 2; r++) begin
        if (cmd_valid[r] && cmd[r].kind == KIND_SENSE) begin
          sensing_r[index_t'(cmd[r].tag)][cmd[r].replica] <= 1'b1;
        end
        if (cmd_valid[r] && cmd[r].kind == KIND_TRANSFER) begin
          moving_r[index_t'(cmd[r].tag)][cmd[r].replica] <= 1'b1;
        end
      end
      if (done_fire && done.kind == KIND_SENSE) sensing_r[index_t'(done.tag)][done.replica] <= 1'b0;
      if (done_fire && done.kind == KIND_TRANSFER)
        moving_r[index_t'(done.tag)][done.replica] <= 1'b0;
      if (timeout_fire && timeout.kind == KIND_SENSE) begin
        sensing_r[index_t'(timeout.tag)][timeout.replica] <= 1'b0;
      end
      if (timeout_fire && timeout.kind == KIND_TRANSFER) begin
        moving_r[index_t'(timeout.tag)][timeout.replica] <= 1'b0;
      end
      if (slot_req_fire) slot_due_r[index_t'(slot_req.tag)] <= 1'b1;
      if (slot_grant_valid) slot_due_r[index_t'(slot_grant.tag)] <= 1'b0;
      if (dispatch_fire) decoding_r[index_t'(dispatch.tag)] <= 1'b1;
      if (result_fire) decoding_r[index_t'(result.tag)] <= 1'b0;
      if (cpl_fire) active_r[index_t'(cpl.tag)] <= 1'b0;
    end
  end

`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      m_job_free :
      assume (!job_valid || (in_range(
          job.tag
      ) && !active_r[index_t'(job.tag)] && job.passes != '0 && int'(job.passes) <= MAX_PASSES));
      m_grant_expected :
      assume (!grant_valid || (in_range(grant.tag) && waiting_r[index_t'(grant.tag)]));
      m_done_expected :
      assume (!done_valid || (in_range(
          done.tag
      ) && pending(
          sensing_r[index_t'(done.tag)], moving_r[index_t'(done.tag)], done.kind, done.replica
      )));
      m_timeout_expected :
      assume (!timeout_valid || (in_range(
          timeout.tag
      ) && pending(
          sensing_r[index_t'(timeout.tag)],
          moving_r[index_t'(timeout.tag)],
          timeout.kind,
          timeout.replica
      )));
      m_settle_once :
      assume (!(done_valid && timeout_valid && done.tag == timeout.tag &&
          done.kind == timeout.kind && done.replica == timeout.replica));
      m_slot_grant_expected :
      assume (!slot_grant_valid || (in_range(
          slot_grant.tag
      ) && slot_due_r[index_t'(slot_grant.tag)]));
      m_result_expected :
      assume (!result_valid || (in_range(result.tag) && decoding_r[index_t'(result.tag)]));
      m_outputs_taken : assume (cpl_ready && slot_req_ready);

      a_pass_bound :
      assert (!wait_valid || (in_range(
          wait_data.tag
      ) && active_r[index_t'(wait_data.tag)] &&
          started_r[index_t'(wait_data.tag)] < passes_r[index_t'(wait_data.tag)]));
      a_one_completion : assert (!cpl_valid || (in_range(cpl.tag) && active_r[index_t'(cpl.tag)]));
      a_completion_passes : assert (!cpl_valid || cpl.passes == started_r[index_t'(cpl.tag)]);
      a_completion_settled : assert (!cpl_valid || !outstanding[index_t'(cpl.tag)]);
      a_slot_request_once :
      assert (!slot_req_fire || (in_range(
          slot_req.tag
      ) && active_r[index_t'(slot_req.tag)] && !slot_due_r[index_t'(slot_req.tag)]));
      a_dispatch_once :
      assert (!dispatch_fire || (in_range(
          dispatch.tag
      ) && active_r[index_t'(dispatch.tag)] && !decoding_r[index_t'(dispatch.tag)]));
    end
  end

  for (genvar r = 0; r < 2; r++) begin : g_replica
    always_comb begin
      if (i_rst_n) begin
        a_request_once :
        assert (!cmd_valid[r] || (in_range(
            cmd[r].tag
        ) && active_r[index_t'(cmd[r].tag)] && cmd[r].replica == (r == 1) &&
            sensing_r[index_t'(cmd[r].tag)] == '0 && moving_r[index_t'(cmd[r].tag)] == '0));
      end
    end
  end
`else
  m_job_free :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) job_valid |-> in_range(
      job.tag
  ) && !active_r[index_t'(job.tag)] && job.passes != '0 && int'(job.passes) <= MAX_PASSES);
  m_grant_expected :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) grant_valid |-> in_range(
      grant.tag
  ) && waiting_r[index_t'(grant.tag)]);
  m_done_expected :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) done_valid |-> in_range(
      done.tag
  ) && pending(
      sensing_r[index_t'(done.tag)], moving_r[index_t'(done.tag)], done.kind, done.replica
  ));
  m_timeout_expected :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) timeout_valid |-> in_range(
      timeout.tag
  ) && pending(
      sensing_r[index_t'(timeout.tag)],
      moving_r[index_t'(timeout.tag)],
      timeout.kind,
      timeout.replica
  ));
  m_settle_once :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      done_valid && timeout_valid && done.tag == timeout.tag |->
      done.kind != timeout.kind || done.replica != timeout.replica);
  m_slot_grant_expected :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) slot_grant_valid |-> in_range(
      slot_grant.tag
  ) && slot_due_r[index_t'(slot_grant.tag)]);
  m_result_expected :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) result_valid |-> in_range(
      result.tag
  ) && decoding_r[index_t'(result.tag)]);
  m_outputs_taken :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) cpl_ready && slot_req_ready);

  a_pass_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_valid |-> in_range(
      wait_data.tag
  ) && active_r[index_t'(wait_data.tag)] &&
      started_r[index_t'(wait_data.tag)] < passes_r[index_t'(wait_data.tag)]);
  a_one_completion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cpl_valid |-> in_range(
      cpl.tag
  ) && active_r[index_t'(cpl.tag)]);
  a_completion_passes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cpl_valid |-> cpl.passes == started_r[index_t'(cpl.tag)]);
  a_completion_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cpl_valid |-> !outstanding[index_t'(cpl.tag)]);
  a_slot_request_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_req_fire |-> in_range(
      slot_req.tag
  ) && active_r[index_t'(slot_req.tag)] && !slot_due_r[index_t'(slot_req.tag)]);
  a_dispatch_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dispatch_fire |-> in_range(
      dispatch.tag
  ) && active_r[index_t'(dispatch.tag)] && !decoding_r[index_t'(dispatch.tag)]);

  for (genvar r = 0; r < 2; r++) begin : g_replica
    a_request_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_valid[r] |-> in_range(
        cmd[r].tag
    ) && active_r[index_t'(cmd[r].tag)] && cmd[r].replica == (r == 1) &&
        sensing_r[index_t'(cmd[r].tag)] == '0 && moving_r[index_t'(cmd[r].tag)] == '0);
  end
`endif

endmodule
