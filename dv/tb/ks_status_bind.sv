// The checkers below share the pass results by tag through this package, so that the sequencer's
// checker can hold each result event to what the writeback reported. Each checker waits for the
// first reset, like the load probes, because the top's reset registers start at random values.
package ks_status_check_pkg;

  localparam int TAG_LIMIT = 128;

  typedef struct packed {
    logic converged;
    logic crc_ok;
    logic host_error;
  } reported_t;

  bit        reported_valid[TAG_LIMIT];
  reported_t reported      [TAG_LIMIT];

endpackage

// stop verdict of one decoder core
module ks_stop_check
  import ks_tb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input int   i_mb,
    input logic i_edge_valid,
    input logic i_edge_last,
    input logic i_layer_parity_bad,
    input logic i_edge_flip,
    input logic i_finish_valid,
    input logic i_finish_converged,
    input int   i_finish_iterations
);

  bit armed = 0;
  bit stopped;
  bit flipped;
  int run;
  int layers;
  logic counted;
  logic layer_end;
  logic layer_clean;
  int run_next;

  // edges behind the stopping layer are squashed and belong to no layer
  assign counted = i_edge_valid && !stopped && !i_finish_valid;
  assign layer_end = counted && i_edge_last;
  assign layer_clean = !i_layer_parity_bad && !flipped && !i_edge_flip;
  assign run_next = layer_clean ? run + 1 : 0;

  always @(posedge i_clk) begin
    if (!i_rst_n) armed <= 1;
    if (!i_rst_n || i_flush) begin
      stopped <= 0;
      flipped <= 0;
      run <= 0;
      layers <= 0;
    end else begin
      if (counted) flipped <= i_edge_last ? 0 : flipped || i_edge_flip;
      if (layer_end) begin
        run <= run_next;
        layers <= layers + 1;
      end
      if (i_finish_valid) stopped <= 1;
      if (armed && i_finish_valid && i_finish_converged) count_status_check(CHECK_CONVERGED_STOP);
    end
  end

  // The flush rises in the cycle after every stop, and disable iff takes current values, so the
  // flush is kept out of it and clears the counts instead.
  a_converged_clean_run :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
      i_finish_valid && i_finish_converged |-> run == i_mb)
  else tb_error($sformatf("%m: a converged stop without a run of Mb clean layers"));
  a_stop_on_clean_run :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
      layer_end && run_next == i_mb |=> i_finish_valid && i_finish_converged)
  else tb_error($sformatf("%m: a run of Mb clean layers without a converged stop"));
  a_stop_iterations :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
      i_finish_valid |-> i_mb > 0 && i_finish_iterations == (layers + i_mb - 1) / i_mb)
  else tb_error($sformatf("%m: iterations differ from the layers processed"));

endmodule

// CRC verdict and pass result of the writeback
module ks_result_check
  import ks_tb_pkg::*;
  import ks_status_check_pkg::*;
(
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_done_push,
    input int           i_done_tag,
    input logic         i_done_converged,
    input logic         i_crc_start,
    input logic         i_crc_half,
    input int           i_info_bits,
    input logic         i_crc_beat_valid,
    input logic [255:0] i_crc_beat,
    input logic         i_verdict,
    input int           i_verdict_tag,
    input logic         i_verdict_converged,
    input logic         i_verdict_crc_ok,
    input logic         i_verdict_data,
    input logic         i_result_valid,
    input logic         i_result_ready,
    input int           i_result_tag,
    input logic         i_result_converged,
    input logic         i_result_crc_ok,
    input logic         i_result_host_error,
    input logic         i_result_calibrated
);

  typedef struct {
    int tag;
    bit converged;
    bit crc_good;
  } pass_t;

  bit armed = 0;
  pass_t done_queue[$];
  pass_t verdict_queue[$];

  // CRC-32C of the data bytes bit by bit, reflected, apart from the engine's residue method
  bit [31:0] crc;
  bit [31:0] stored;
  int skip;
  int bits;
  int info_bits;

  logic crc_good;
  logic done_known;
  int done_tag;
  logic done_converged;
  logic verdict_known;
  int verdict_tag;
  logic verdict_converged;
  logic verdict_crc_good;
  logic result_taken;

  assign crc_good = bits == info_bits && ~crc == stored;
  assign result_taken = i_result_valid && i_result_ready;

  always_comb begin
    done_known = done_queue.size() != 0;
    done_tag = done_known ? done_queue[0].tag : -1;
    done_converged = done_known && done_queue[0].converged;
    verdict_known = verdict_queue.size() != 0;
    verdict_tag = verdict_known ? verdict_queue[0].tag : -1;
    verdict_converged = verdict_known && verdict_queue[0].converged;
    verdict_crc_good = verdict_known && verdict_queue[0].crc_good;
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed <= 1;
      done_queue.delete();
      verdict_queue.delete();
      reported_valid = '{default: 0};
    end else if (armed) begin
      if (i_crc_start) begin
        crc = '1;
        stored = '0;
        skip = i_crc_half ? 128 : 0;
        bits = 0;
        info_bits = i_info_bits;
      end else if (i_crc_beat_valid) begin
        for (int j = 0; j < 256; j++) begin
          if (skip > 0) begin
            skip--;
          end else begin
            if (bits < info_bits - 32) begin
              crc = (crc >> 1) ^ ((crc[0] ^ i_crc_beat[j]) ? 32'h82F6_3B78 : 32'h0);
            end else if (bits < info_bits) begin
              stored[bits-(info_bits-32)] = i_crc_beat[j];
            end
            bits++;
          end
        end
      end

      if (i_verdict && done_known) begin
        verdict_queue.push_back('{tag: done_tag, converged: done_converged, crc_good: crc_good});
        void'(done_queue.pop_front());
      end
      if (result_taken && verdict_known) begin
        reported_valid[i_result_tag%TAG_LIMIT] = 1;
        reported[i_result_tag%TAG_LIMIT] = '{i_result_converged, i_result_crc_ok,
                                              i_result_host_error};
        count_status_check(CHECK_PASS_RESULT);
        if (i_result_converged && i_result_crc_ok) count_status_check(CHECK_CORRECTED_RESULT);
        if (i_result_converged && !i_result_crc_ok) count_status_check(CHECK_MISCORRECTED_RESULT);
        void'(verdict_queue.pop_front());
      end
      if (i_done_push)
        done_queue.push_back('{tag: i_done_tag, converged: i_done_converged, crc_good: 0});
    end
  end

  a_verdict_of_done :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
      i_verdict |-> i_verdict_tag == done_tag && i_verdict_converged == done_converged)
  else tb_error($sformatf("%m: a CRC verdict on another tag or convergence than its done"));
  a_verdict_crc :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
      i_verdict |-> bits == info_bits && i_verdict_crc_ok == crc_good)
  else tb_error($sformatf("%m: a CRC verdict that differs from the CRC-32C of the data bytes"));
  a_data_only_corrected :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
      i_verdict |-> i_verdict_data == (done_converged && crc_good))
  else tb_error($sformatf("%m: a data flag that differs from a converged decode with a good CRC"));
  a_result_of_verdict :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
      result_taken |-> i_result_tag == verdict_tag && i_result_converged == verdict_converged
      && i_result_crc_ok == verdict_crc_good)
  else tb_error($sformatf("%m: a pass result that differs from its verdict"));
  a_result_corrected_flags :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
      result_taken && (i_result_host_error || i_result_calibrated)
      |-> i_result_converged && i_result_crc_ok)
  else tb_error($sformatf("%m: host error or calibrated on a pass that is not corrected"));

endmodule

// completion status, decided in the last stage of the sequencer's event pipeline
module ks_status_check
  import ks_pkg::*;
  import ks_tb_pkg::*;
  import ks_status_check_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_decide,
    input int          i_tag,
    input logic        i_result_event,
    input logic        i_converged,
    input logic        i_crc_ok,
    input logic        i_host_error,
    input int          i_result_iterations,
    input logic        i_result_calibrated,
    input logic        i_erased_job,
    input int          i_pass,
    input int          i_passes,
    input logic        i_next_pass,
    input logic        i_miscorrection,
    input logic        i_crc_flag,
    input logic        i_cpl_valid,
    input int          i_cpl_status,
    input int          i_cpl_passes,
    input int          i_cpl_iterations,
    input logic [ 1:0] i_cpl_excluded,
    input logic [15:0] i_cpl_flags
);

  localparam int CORRECTED = int'(STATUS_CORRECTED);
  localparam int CORRECTED_SINGLE = int'(STATUS_CORRECTED_SINGLE);
  localparam int ERASED = int'(STATUS_ERASED);
  localparam int UNCORRECTABLE = int'(STATUS_UNCORRECTABLE);
  localparam int HOST_ERROR = int'(STATUS_HOST_ERROR);

  bit armed = 0;
  logic decided;
  logic corrected;
  logic good_result;
  logic failed_result;
  logic last_pass;
  logic reported_known;
  reported_t reported_result;

  initial status_checkers_bound = 1;

  assign decided = i_decide && i_cpl_valid;
  assign corrected = i_cpl_status == CORRECTED || i_cpl_status == CORRECTED_SINGLE;
  assign good_result = i_result_event && i_converged && i_crc_ok && !i_host_error;
  assign failed_result = i_result_event && !i_host_error && !(i_converged && i_crc_ok);
  assign last_pass = i_pass + 1 >= i_passes;

  always_comb begin
    reported_known = reported_valid[i_tag%TAG_LIMIT];
    reported_result = reported[i_tag%TAG_LIMIT];
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) armed <= 1;
    else if (armed && decided) begin
      foreach (DECIDED_STATUS[i])
        if (i_cpl_status == DECIDED_STATUS[i]) count_status_check(status_check_e'(i));
    end
  end

  a_corrected_verdict :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
      decided && corrected |-> good_result)
  else tb_error($sformatf("%m: corrected status without a converged decode with a good CRC"));
  a_corrected_single_rule :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
      decided && corrected
      |-> (i_cpl_status == CORRECTED_SINGLE) == (i_cpl_excluded != 2'b00)
      && i_cpl_excluded != 2'b11)
  else tb_error($sformatf("%m: corrected status that does not follow the excluded replicas"));
  a_good_result_completes :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
      i_decide && good_result |-> i_cpl_valid && corrected)
  else tb_error($sformatf("%m: a corrected pass that does not complete as corrected"));
  a_host_error_status :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
      i_decide && i_result_event && i_host_error |-> i_cpl_valid && i_cpl_status == HOST_ERROR)
  else tb_error($sformatf("%m: a host error that does not complete as HOST_ERROR"));
  a_host_error_result :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
      decided && i_cpl_status == HOST_ERROR |-> i_result_event && i_host_error)
  else tb_error($sformatf("%m: HOST_ERROR without a host error"));
  a_failed_pass :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
      i_decide && failed_result
      |-> last_pass ? i_cpl_valid && i_cpl_status == UNCORRECTABLE : !i_cpl_valid && i_next_pass)
  else tb_error($sformatf(
      "%m: a failed pass that neither starts the next nor ends the job as uncorrectable"));
  a_miscorrection :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
      i_decide && failed_result && i_converged |-> i_miscorrection && i_crc_flag)
  else tb_error($sformatf("%m: a miscorrection not counted or not flagged"));
  a_uncorrectable_passes :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
      decided && i_cpl_status == UNCORRECTABLE |-> i_cpl_passes == i_passes)
  else tb_error($sformatf("%m: uncorrectable before the last pass"));
  a_erased_status :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
      decided && i_cpl_status == ERASED
      |-> i_erased_job && i_cpl_excluded == 2'b00 && i_cpl_flags[FLAG_ERASED_A]
      && i_cpl_flags[FLAG_ERASED_B])
  else tb_error($sformatf(
      "%m: ERASED without both replicas erased, or with replicas excluded or unflagged"));
  a_erased_completes :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
      i_decide && i_erased_job |-> i_cpl_valid && i_cpl_status == ERASED)
  else tb_error($sformatf("%m: both replicas erased without completing as ERASED"));
  a_decode_fields :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
      decided && i_result_event |-> i_cpl_iterations == i_result_iterations
      && i_cpl_flags[FLAG_CALIBRATED] == i_result_calibrated)
  else tb_error($sformatf("%m: iterations or CALIBRATED differ from the last pass result"));
  a_status_known :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
      decided |-> corrected || i_cpl_status inside {ERASED, UNCORRECTABLE, HOST_ERROR})
  else tb_error($sformatf("%m: a status that the sequencer may not decide"));
  a_result_as_reported :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
      i_decide && i_result_event
      |-> reported_known && reported_result == {i_converged, i_crc_ok, i_host_error})
  else tb_error($sformatf("%m: a pass result event that differs from what the writeback reported"));

endmodule

bind ks_dec_write ks_stop_check stop_check (
  .i_clk(i_clk),
  .i_rst_n(i_rst_n),
  .i_flush(i_flush),
  .i_mb(int'(i_mb)),
  .i_edge_valid(valid5_r),
  .i_edge_last(tag5_r.last),
  .i_layer_parity_bad(syndrome_bad5_r),
  .i_edge_flip(|(i_flip & slice_valid)),
  .i_finish_valid(o_finish_valid),
  .i_finish_converged(o_finish_converged),
  .i_finish_iterations(int'(o_finish_iterations))
);

bind ks_writeback ks_result_check result_check (
  .i_clk(i_clk),
  .i_rst_n(i_rst_n),
  .i_done_push(done_push),
  .i_done_tag(int'(i_buffer_job[done_index][i_done[done_index].buffer].tag)),
  .i_done_converged(i_done[done_index].converged),
  .i_crc_start(crc_start),
  .i_crc_half(!z256 && info_columns[0]),
  .i_info_bits(int'(info_columns) * (z256 ? 256 : 128)),
  .i_crc_beat_valid(beat_valid && !phase_dma_r),
  .i_crc_beat(beat),
  .i_verdict(record_push),
  .i_verdict_tag(int'(record_in.tag)),
  .i_verdict_converged(record_in.converged),
  .i_verdict_crc_ok(record_in.crc_ok),
  .i_verdict_data(record_in.dma),
  .i_result_valid(o_result_valid),
  .i_result_ready(i_result_ready),
  .i_result_tag(int'(o_result.tag)),
  .i_result_converged(o_result.converged),
  .i_result_crc_ok(o_result.crc_ok),
  .i_result_host_error(o_result.host_error),
  .i_result_calibrated(o_result.calibrated)
);

bind ks_seq_engine ks_status_check status_check (
  .i_clk(i_clk),
  .i_rst_n(i_rst_n),
  .i_decide(s3_valid_r),
  .i_tag(int'(s3_r.event_data.tag)),
  .i_result_event(s3_r.event_data.kind == EVENT_RESULT),
  .i_converged(s3_r.event_data.result.converged),
  .i_crc_ok(s3_r.event_data.result.crc_ok),
  .i_host_error(s3_r.event_data.result.host_error),
  .i_result_iterations(int'(s3_r.event_data.result.iterations)),
  .i_result_calibrated(s3_r.event_data.result.calibrated),
  .i_erased_job(classify && s3_r.erased_job),
  .i_pass(int'(s3_r.ctx.pass)),
  .i_passes(int'(s3_r.ctx.passes)),
  .i_next_pass(actions.wait_valid),
  .i_miscorrection(actions.miscorrection),
  .i_crc_flag(next.flags[FLAG_CRC_FAIL]),
  .i_cpl_valid(actions.cpl_valid),
  .i_cpl_status(int'(actions.cpl.status)),
  .i_cpl_passes(int'(actions.cpl.passes)),
  .i_cpl_iterations(int'(actions.cpl.iterations)),
  .i_cpl_excluded(actions.cpl.excluded),
  .i_cpl_flags(16'(actions.cpl.flags))
);
