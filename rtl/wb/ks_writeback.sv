module ks_writeback
  import ks_pkg::*;
  import ks_wb_pkg::*;
#(
    parameter  int NUM_CORES  = 4,
    parameter  int BEAT_DEPTH = 16,
    parameter  int JOB_DEPTH  = 4,
    localparam int NUM_PARAMS = NUM_CODES * NUM_VERSIONS
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_done_valid      [ NUM_CORES],
    output logic                     o_done_ready      [ NUM_CORES],
    input  decode_done_t             i_done            [ NUM_CORES],
    input  decode_job_t              i_buffer_job      [ NUM_CORES][2],
    input  code_params_t             i_params          [NUM_PARAMS],
    output logic                     o_unload_valid    [ NUM_CORES],
    output logic                     o_unload_buffer,
    output column_t                  o_unload_column,
    input  logic                     i_unload_valid    [ NUM_CORES],
    input  logic         [LANES-1:0] i_unload_data     [ NUM_CORES],
    output logic                     o_wr_addr_valid,
    input  logic                     i_wr_addr_ready,
    output axi_addr_t                o_wr_addr,
    output logic                     o_wr_data_valid,
    input  logic                     i_wr_data_ready,
    output axi_wdata_t               o_wr_data,
    input  logic                     i_wr_resp_valid,
    output logic                     o_wr_resp_ready,
    input  logic         [      1:0] i_wr_resp,
    output logic                     o_result_valid,
    input  logic                     i_result_ready,
    output pass_result_t             o_result,
    output logic                     o_release_valid,
    output core_t                    o_release_core,
    output logic                     o_release_buffer,
    output logic                     o_cal_start,
    output tag_t                     o_cal_tag,
    output slot_t                    o_cal_slot,
    output logic                     o_cal_z256,
    output logic                     o_cal_column_valid,
    output column_t                  o_cal_column,
    output logic         [LANES-1:0] o_cal_data,
    output logic                     o_cal_crc_valid,
    output logic                     o_cal_crc_good,
    input  logic                     i_cal_claimed
);

  localparam int CORE_INDEX_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam int BEAT_FILL_W = $clog2(BEAT_DEPTH + 1);

  typedef struct packed {
    core_t        core;
    decode_done_t done;
  } finished_t;

  typedef struct packed {
    tag_t  tag;
    logic  converged;
    logic  crc_ok;
    iter_t iterations;
    logic  dma;
    logic  calibrated;
  } job_record_t;

  typedef enum logic [2:0] {
    READ_IDLE,
    READ_SETUP,
    READ_PREPARE,
    READ_CRC,
    READ_CRC_WAIT,
    READ_DMA_WAIT,
    READ_DMA,
    READ_DRAIN
  } read_state_e;

  // completion order
  logic        [   NUM_CORES-1:0] done_request;
  logic        [   NUM_CORES-1:0] done_grant;
  logic        [CORE_INDEX_W-1:0] done_index;
  logic                           done_any;
  logic                           done_push_ready;
  logic                           done_push;
  logic                           finished_valid;
  logic                           finished_pop;
  finished_t                      finished_head;

  // read engine
  read_state_e                    state_r;
  read_state_e                    state_nxt;
  core_t                          core_r;
  logic                           buffer_r;
  logic                           converged_r;
  iter_t                          iterations_r;
  tag_t                           tag_r;
  slot_t                          slot_r;
  code_id_t                       code_r;
  version_t                       version_r;
  addr_t                          dest_r;
  logic        [CORE_INDEX_W-1:0] core_index;
  logic        [       COL_W-1:0] nb;
  logic        [         ROW_W:0] mb;
  logic                           z256;
  logic        [       COL_W-1:0] info_columns;
  logic        [       COL_W-1:0] columns_r;
  logic                           z256_r;
  logic                           odd_r;
  logic                           phase_dma_r;
  column_t                        read_column_r;
  column_t                        return_column_r;
  logic                           read_issue;
  logic                           last_issue;
  logic                           unload_valid_r;
  column_t                        unload_column_r;
  logic                           crc_start;
  logic                           dma_start;
  logic                           release_r;

  // returned columns and beats
  logic                           returned_valid_r;
  logic        [       LANES-1:0] returned_r;
  logic                           last_return;
  logic        [      HALF_W-1:0] half_r;
  logic                           half_valid_r;
  logic                           beat_valid;
  logic                           beat_partial;
  logic        [      BEAT_W-1:0] beat;
  logic        [         COL_W:0] reserved_r;
  logic        [ BEAT_FILL_W-1:0] beat_count;

  // crc and data engines
  logic                           crc_done;
  logic                           crc_match;
  logic                           dma_busy;
  logic                           dma_done_valid;
  logic                           dma_done_error;

  // results in job order
  logic                           record_push_ready;
  logic                           record_push;
  job_record_t                    record_in;
  logic                           record_valid;
  logic                           record_pop;
  job_record_t                    record_head;
  logic                           outcome_push_ready;
  logic                           outcome_valid;
  logic                           outcome_error;

  // done handshakes into one queue, round robin among cores finishing together
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) done_request[c] = i_done_valid[c];
  end

  ks_rr_arb #(
      .N(NUM_CORES)
  ) done_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_request    (done_request),
      .i_advance    (done_push),
      .o_grant      (done_grant),
      .o_grant_index(done_index),
      .o_grant_valid(done_any)
  );

  assign done_push = done_any && done_push_ready;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) o_done_ready[c] = done_grant[c] && done_push_ready;
  end



  logic [$clog2(2 * NUM_CORES + 1)-1:0] finished_count_unused;
  logic finished_full_unused;
  logic finished_empty_unused;

  ks_fifo #(
      .WIDTH($bits(finished_t)),
      .DEPTH(2 * NUM_CORES)
  ) finished (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(done_push),
      .o_push_ready(done_push_ready),
      .i_push_data ({core_t'(done_index), i_done[done_index]}),
      .o_pop_valid (finished_valid),
      .i_pop_ready (finished_pop),
      .o_pop_data  (finished_head),
      .o_count     (finished_count_unused),
      .o_full      (finished_full_unused),
      .o_empty     (finished_empty_unused)
  );

  // read engine: a CRC pass over the information columns, then a data pass if it converged
  assign core_index = CORE_INDEX_W'(core_r);
  assign nb = i_params[{code_r, version_r}].nb;
  assign mb = i_params[{code_r, version_r}].mb;
  assign z256 = i_params[{code_r, version_r}].z256;
  assign info_columns = nb - COL_W'(mb);
  assign finished_pop = state_r == READ_IDLE && finished_valid && record_push_ready;
  assign last_issue = read_column_r == columns_r - 1'b1;
  assign crc_start = state_r == READ_PREPARE;
  assign dma_start = state_r == READ_DMA_WAIT && !dma_busy;

  always_comb begin
    read_issue = 1'b0;
    if (state_r == READ_CRC) read_issue = 1'b1;
    if (state_r == READ_DMA)
      read_issue = (COL_W + 1)'(beat_count) + reserved_r < (COL_W + 1)'(unsigned'(BEAT_DEPTH));
  end

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      READ_IDLE: if (finished_pop) state_nxt = READ_SETUP;
      READ_SETUP: state_nxt = READ_PREPARE;
      READ_PREPARE: state_nxt = READ_CRC;
      READ_CRC: if (last_issue) state_nxt = READ_CRC_WAIT;
      READ_CRC_WAIT: begin
        if (crc_done) state_nxt = converged_r && crc_match ? READ_DMA_WAIT : READ_IDLE;
      end
      READ_DMA_WAIT: if (!dma_busy) state_nxt = READ_DMA;
      READ_DMA: if (read_issue && last_issue) state_nxt = READ_DRAIN;
      READ_DRAIN: if (last_return) state_nxt = READ_IDLE;
      default: state_nxt = READ_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= READ_IDLE;
      unload_valid_r <= 1'b0;
      release_r      <= 1'b0;
    end else begin
      state_r <= state_nxt;
      unload_valid_r <= read_issue;
      release_r      <= (state_r == READ_CRC_WAIT && crc_done && !(converged_r && crc_match))
          || (state_r == READ_DRAIN && last_return);
    end
  end

  // core_r selects a core's unload valid, so it is reset. In a build with one core its value
  // out of reset could otherwise index past the valid vector.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) core_r <= '0;
    else if (finished_pop) core_r <= finished_head.core;
  end

  always_ff @(posedge i_clk) begin
    if (finished_pop) begin
      buffer_r     <= finished_head.done.buffer;
      converged_r  <= finished_head.done.converged;
      iterations_r <= finished_head.done.iterations;
    end
    if (state_r == READ_SETUP) begin
      tag_r     <= i_buffer_job[core_index][buffer_r].tag;
      slot_r    <= i_buffer_job[core_index][buffer_r].slot;
      code_r    <= i_buffer_job[core_index][buffer_r].code;
      version_r <= i_buffer_job[core_index][buffer_r].version;
      dest_r    <= i_buffer_job[core_index][buffer_r].dest;
    end
    if (state_r == READ_PREPARE) begin
      columns_r <= info_columns;
      z256_r    <= z256;
      odd_r     <= info_columns[0];
    end
    if (crc_start || dma_start) begin
      read_column_r <= '0;
      phase_dma_r   <= dma_start;
    end else if (read_issue) begin
      read_column_r <= read_column_r + 1'b1;
    end
    if (read_issue) unload_column_r <= read_column_r;
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_unload
    assign o_unload_valid[c] = unload_valid_r && core_r == core_t'(c) && i_rst_n;
  end

  assign o_unload_buffer  = buffer_r;
  assign o_unload_column  = unload_column_r;
  assign o_release_valid  = release_r && i_rst_n;
  assign o_release_core   = core_r;
  assign o_release_buffer = buffer_r;

  // returned columns, paired into beats when Z is 128
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) returned_valid_r <= 1'b0;
    else returned_valid_r <= i_unload_valid[core_index];
  end

  always_ff @(posedge i_clk) begin
    if (i_unload_valid[core_index]) returned_r <= i_unload_data[core_index];
  end

  assign last_return = returned_valid_r && return_column_r == columns_r - 1'b1;

  always_comb begin
    beat_valid   = 1'b0;
    beat_partial = 1'b0;
    beat         = returned_r;
    if (returned_valid_r) begin
      if (z256_r) begin
        beat_valid = 1'b1;
      end else if (half_valid_r) begin
        beat_valid = 1'b1;
        beat = {returned_r[HALF_W-1:0], half_r};
      end else if (phase_dma_r && last_return) begin
        beat_valid = 1'b1;
        beat_partial = 1'b1;
        beat = {{HALF_W{1'b0}}, returned_r[HALF_W-1:0]};
      end
    end
  end

  // With Z of 128 and an odd column count the CRC pass starts with a half beat of zeros, from
  // a register value that those zeros turn into the usual initial value.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_valid_r <= 1'b0;
    end else if (crc_start) begin
      half_valid_r <= !z256 && info_columns[0];
    end else if (dma_start) begin
      half_valid_r <= 1'b0;
    end else if (returned_valid_r && !z256_r) begin
      half_valid_r <= !half_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (crc_start) half_r <= '0;
    else if (returned_valid_r && !half_valid_r) half_r <= returned_r[HALF_W-1:0];
    if (crc_start || dma_start) return_column_r <= '0;
    else if (returned_valid_r) return_column_r <= return_column_r + 1'b1;
  end

  // columns read for the data pass and not yet in a beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_r <= '0;
    end else begin
      reserved_r <= reserved_r + (COL_W + 1)'(state_r == READ_DMA && read_issue)
          - (phase_dma_r && beat_valid ? (z256_r || beat_partial ? (COL_W + 1)'(1) : (COL_W + 1)'(2)) : '0);
    end
  end

  ks_wb_crc crc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (crc_start),
      .i_start_half(!z256 && info_columns[0]),
      .i_beat_valid(beat_valid && !phase_dma_r),
      .i_beat_last (last_return),
      .i_beat      (beat),
      .o_done      (crc_done),
      .o_match     (crc_match)
  );

  ks_wb_dma #(
      .BEAT_DEPTH(BEAT_DEPTH)
  ) dma (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_task_valid    (dma_start),
      .i_task_dest     (dest_r),
      .i_task_beats    (z256_r ? columns_r : (columns_r >> 1) + COL_W'(odd_r)),
      .i_task_partial  (!z256_r && odd_r),
      .o_busy          (dma_busy),
      .i_beat_valid    (beat_valid && phase_dma_r),
      .i_beat          (beat),
      .o_beat_count    (beat_count),
      .o_wr_addr_valid (o_wr_addr_valid),
      .i_wr_addr_ready (i_wr_addr_ready),
      .o_wr_addr       (o_wr_addr),
      .o_wr_data_valid (o_wr_data_valid),
      .i_wr_data_ready (i_wr_data_ready),
      .o_wr_data       (o_wr_data),
      .i_wr_resp_valid (i_wr_resp_valid),
      .o_wr_resp_ready (o_wr_resp_ready),
      .i_wr_resp       (i_wr_resp),
      .o_job_done_valid(dma_done_valid),
      .o_job_done_error(dma_done_error)
  );

  // the CRC read, shown to calibration
  assign o_cal_start = crc_start;
  assign o_cal_tag = tag_r;
  assign o_cal_slot = slot_r;
  assign o_cal_z256 = z256;
  assign o_cal_column_valid = returned_valid_r && !phase_dma_r && i_rst_n;
  assign o_cal_column = return_column_r;
  assign o_cal_data = returned_r;
  assign o_cal_crc_valid = record_push;
  assign o_cal_crc_good = converged_r && crc_match;

  // pass results leave in job order, a data job after its last write response
  assign record_push = state_r == READ_CRC_WAIT && crc_done;
  assign record_in = '{
          tag: tag_r,
          converged: converged_r,
          crc_ok: crc_match,
          iterations: iterations_r,
          dma: converged_r && crc_match,
          calibrated: i_cal_claimed && converged_r && crc_match
      };



  logic [$clog2(JOB_DEPTH + 1)-1:0] records_count_unused;
  logic records_full_unused;
  logic records_empty_unused;

  ks_fifo #(
      .WIDTH($bits(job_record_t)),
      .DEPTH(JOB_DEPTH)
  ) records (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(record_push),
      .o_push_ready(record_push_ready),
      .i_push_data (record_in),
      .o_pop_valid (record_valid),
      .i_pop_ready (record_pop),
      .o_pop_data  (record_head),
      .o_count     (records_count_unused),
      .o_full      (records_full_unused),
      .o_empty     (records_empty_unused)
  );



  logic [$clog2(JOB_DEPTH + 1)-1:0] outcomes_count_unused;
  logic outcomes_full_unused;
  logic outcomes_empty_unused;

  ks_fifo #(
      .WIDTH(1),
      .DEPTH(JOB_DEPTH)
  ) outcomes (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(dma_done_valid),
      .o_push_ready(outcome_push_ready),
      .i_push_data (dma_done_error),
      .o_pop_valid (outcome_valid),
      .i_pop_ready (record_pop && record_head.dma),
      .o_pop_data  (outcome_error),
      .o_count     (outcomes_count_unused),
      .o_full      (outcomes_full_unused),
      .o_empty     (outcomes_empty_unused)
  );

  assign o_result_valid = record_valid && (!record_head.dma || outcome_valid) && i_rst_n;
  assign o_result = '{
          tag: record_head.tag,
          converged: record_head.converged,
          crc_ok: record_head.crc_ok,
          host_error: record_head.dma && outcome_error,
          iterations: record_head.iterations,
          calibrated: record_head.calibrated
      };
  assign record_pop = o_result_valid && i_result_ready;

`ifndef SYNTHESIS
  a_done_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_any |-> done_push_ready);
  a_outcome_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dma_done_valid |-> outcome_push_ready);
  a_record_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) record_push |-> record_push_ready);
  a_columns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == READ_CRC |-> columns_r != '0 && columns_r < COL_W'(unsigned'(NB_MAX)));
  a_core_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(core_r) < NUM_CORES);
  a_returns_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      returned_valid_r |-> return_column_r < read_column_r);
  a_result_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result_valid && !i_result_ready |=> o_result_valid && $stable(
      o_result
  ));
  a_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (COL_W + 1)'(beat_count) + reserved_r <= (COL_W + 1)'(unsigned'(BEAT_DEPTH)));
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_checks
    a_unload_from_reader :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_unload_valid[c] |-> core_r == core_t'(c));
  end
`endif

endmodule
