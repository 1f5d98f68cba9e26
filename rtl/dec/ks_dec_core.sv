module ks_dec_core
  import ks_pkg::*;
  import ks_dec_pkg::*;
#(
    parameter int Q_DEPTH = 80
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_load_valid,
    input  logic                                  i_load_buffer,
    input  column_t                               i_load_column,
    input  logic          [ LANES-1:0][LLR_W-1:0] i_load_llr,
    input  logic                                  i_sched_valid,
    input  logic                                  i_sched_buffer,
    input  logic          [CIRC_W-1:0]            i_sched_addr,
    input  sched_entry_t                          i_sched_entry,
    input  logic                                  i_start_valid,
    output logic                                  o_start_ready,
    input  decode_start_t                         i_start,
    output logic                                  o_done_valid,
    input  logic                                  i_done_ready,
    output decode_done_t                          o_done,
    input  logic                                  i_unload_valid,
    input  logic                                  i_unload_buffer,
    input  column_t                               i_unload_column,
    output logic                                  o_unload_valid,
    output logic          [ LANES-1:0]            o_unload_data,
    input  logic                                  i_release_valid,
    input  logic                                  i_release_buffer
);

  localparam int POINTER_W = $clog2(Q_DEPTH);

  // Every request input is registered once, the load controls in one copy per slice and one for
  // the spine. All requests take the same cycle, so the spine and the slices see them in port order.
  logic                                  load_valid_r      [SLICES+1];
  logic                                  load_buffer_r     [SLICES+1];
  column_t                               load_column_r     [SLICES+1];
  logic          [ LANES-1:0][LLR_W-1:0] load_llr_r;
  logic                                  sched_valid_r;
  logic                                  sched_buffer_r;
  logic          [CIRC_W-1:0]            sched_addr_r;
  sched_entry_t                          sched_entry_r;
  logic                                  start_valid_r;
  decode_start_t                         start_r;
  logic                                  spine_start_ready;
  logic                                  unload_valid_r;
  logic                                  unload_buffer_r;
  column_t                               unload_column_r;
  logic                                  release_valid_r;
  logic                                  release_buffer_r;

  // the attribute keeps synthesis from joining the equal copies
  (* dont_touch = "true" *)
  always_ff @(posedge i_clk) begin
    for (int copy = 0; copy <= SLICES; copy++) begin
      load_buffer_r[copy] <= i_load_buffer;
      load_column_r[copy] <= i_load_column;
      if (!i_rst_n) load_valid_r[copy] <= 1'b0;
      else load_valid_r[copy] <= i_load_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    load_llr_r <= i_load_llr;
    sched_buffer_r <= i_sched_buffer;
    sched_addr_r <= i_sched_addr;
    sched_entry_r <= i_sched_entry;
    unload_buffer_r <= i_unload_buffer;
    unload_column_r <= i_unload_column;
    release_buffer_r <= i_release_buffer;
    if (!i_rst_n) begin
      sched_valid_r   <= 1'b0;
      unload_valid_r  <= 1'b0;
      release_valid_r <= 1'b0;
    end else begin
      sched_valid_r   <= i_sched_valid;
      unload_valid_r  <= i_unload_valid;
      release_valid_r <= i_release_valid;
    end
  end

  // decode start, a register slice in front of the spine's start queue
  assign o_start_ready = i_rst_n && (!start_valid_r || spine_start_ready);

  always_ff @(posedge i_clk) begin
    if (i_start_valid && o_start_ready) start_r <= i_start;
    if (!i_rst_n) start_valid_r <= 1'b0;
    else if (o_start_ready) start_valid_r <= i_start_valid;
  end

  // spine to slices
  logic                       flush;
  logic                       current;
  logic                       issue_valid;
  forward_e                   issue_forward;
  column_t                    issue_column;
  post_vec_t                  source;
  post_vec_t                  aligned;
  logic                       read_valid;
  logic                       read_first;
  edge_addr_t                 read_address;
  row_t                       read_row;
  logic                       old_first;
  index_t                     old_position;
  logic                       old_zero;
  logic                       min_valid;
  logic                       min_first;
  logic                       min_last;
  index_t                     min_position;
  logic                       write_valid;
  edge_addr_t                 write_address;
  row_t                       write_row;
  logic       [POINTER_W-1:0] push_pointer;
  logic                       pop;
  logic       [POINTER_W-1:0] pop_pointer;
  logic       [   SLICES-1:0] parity;
  logic       [   SLICES-1:0] flip;
  logic       [   SLICES-1:0] commit_valid;
  column_t                    commit_column;
  logic                       unload_read_valid;
  logic                       unload_read_buffer;
  column_t                    unload_read_column;
  logic       [    LANES-1:0] unload_hard;

  ks_dec_spine #(
      .Q_DEPTH(Q_DEPTH)
  ) u_spine (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_load_valid        (load_valid_r[SLICES]),
      .i_load_buffer       (load_buffer_r[SLICES]),
      .i_load_column       (load_column_r[SLICES]),
      .i_sched_valid       (sched_valid_r),
      .i_sched_buffer      (sched_buffer_r),
      .i_sched_addr        (sched_addr_r),
      .i_sched_entry       (sched_entry_r),
      .i_start_valid       (start_valid_r),
      .o_start_ready       (spine_start_ready),
      .i_start             (start_r),
      .o_done_valid        (o_done_valid),
      .i_done_ready        (i_done_ready),
      .o_done              (o_done),
      .i_unload_valid      (unload_valid_r),
      .i_unload_buffer     (unload_buffer_r),
      .i_unload_column     (unload_column_r),
      .o_unload_valid      (o_unload_valid),
      .o_unload_data       (o_unload_data),
      .i_release_valid     (release_valid_r),
      .i_release_buffer    (release_buffer_r),
      .o_flush             (flush),
      .o_current           (current),
      .o_issue_valid       (issue_valid),
      .o_issue_forward     (issue_forward),
      .o_issue_column      (issue_column),
      .i_source            (source),
      .o_aligned           (aligned),
      .o_read_valid        (read_valid),
      .o_read_first        (read_first),
      .o_read_address      (read_address),
      .o_read_row          (read_row),
      .o_old_first         (old_first),
      .o_old_position      (old_position),
      .o_old_zero          (old_zero),
      .o_min_valid         (min_valid),
      .o_min_first         (min_first),
      .o_min_last          (min_last),
      .o_min_position      (min_position),
      .o_write_valid       (write_valid),
      .o_write_address     (write_address),
      .o_write_row         (write_row),
      .o_push_pointer      (push_pointer),
      .o_pop               (pop),
      .o_pop_pointer       (pop_pointer),
      .i_parity            (parity),
      .i_flip              (flip),
      .o_commit_valid      (commit_valid),
      .o_commit_column     (commit_column),
      .o_unload_read_valid (unload_read_valid),
      .o_unload_read_buffer(unload_read_buffer),
      .o_unload_read_column(unload_read_column),
      .i_unload_hard       (unload_hard)
  );

  // lane slices, each with its share of the load word, the read and aligned words and the unload
  for (genvar s = 0; s < SLICES; s++) begin : g_slices
    localparam int FIRST_LANE = s * SLICE_LANES;

    slice_post_t slice_source;

    assign source[FIRST_LANE+:SLICE_LANES] = slice_source;

    ks_dec_slice #(
        .Q_DEPTH(Q_DEPTH)
    ) u_slice (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_load_valid   (load_valid_r[s]),
        .i_load_buffer  (load_buffer_r[s]),
        .i_load_column  (load_column_r[s]),
        .i_load_llr     (load_llr_r[FIRST_LANE+:SLICE_LANES]),
        .i_flush        (flush),
        .i_current      (current),
        .i_issue_valid  (issue_valid),
        .i_issue_forward(issue_forward),
        .i_issue_column (issue_column),
        .o_source       (slice_source),
        .i_aligned      (aligned[FIRST_LANE+:SLICE_LANES]),
        .i_read_valid   (read_valid),
        .i_read_first   (read_first),
        .i_read_address (read_address),
        .i_read_row     (read_row),
        .i_old_first    (old_first),
        .i_old_position (old_position),
        .i_old_zero     (old_zero),
        .i_min_valid    (min_valid),
        .i_min_first    (min_first),
        .i_min_last     (min_last),
        .i_min_position (min_position),
        .i_write_valid  (write_valid),
        .i_write_address(write_address),
        .i_write_row    (write_row),
        .i_push_pointer (push_pointer),
        .i_pop          (pop),
        .i_pop_pointer  (pop_pointer),
        .o_parity       (parity[s]),
        .o_flip         (flip[s]),
        .i_commit_valid (commit_valid[s]),
        .i_commit_column(commit_column),
        .i_unload_valid (unload_read_valid),
        .i_unload_buffer(unload_read_buffer),
        .i_unload_column(unload_read_column),
        .o_unload_hard  (unload_hard[FIRST_LANE+:SLICE_LANES])
    );
  end

`ifndef SYNTHESIS
  a_quiet_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_start_ready && !o_done_valid && !o_unload_valid);

  // input registers follow the ports by exactly one cycle
  a_load_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> load_valid_r[SLICES] == $past(
      i_load_valid
  ) && (!load_valid_r[SLICES] || load_column_r[SLICES] == $past(
      i_load_column
  ) && load_buffer_r[SLICES] == $past(
      i_load_buffer
  )));

  for (genvar copy = 0; copy < SLICES; copy++) begin : g_load_copies
    a_load_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        load_valid_r[copy] == load_valid_r[SLICES] && (!load_valid_r[SLICES]
        || load_buffer_r[copy] == load_buffer_r[SLICES]
        && load_column_r[copy] == load_column_r[SLICES]));
  end

  a_unload_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> unload_valid_r == $past(
      i_unload_valid
  ) && release_valid_r == $past(
      i_release_valid
  ) && sched_valid_r == $past(
      i_sched_valid
  ));

  // The spine's start queue has room for both buffers, so a legal start never waits in the
  // register and keeps its place between the loads and writes around it.
  a_start_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_valid_r |-> spine_start_ready);

  a_start_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start_valid && !o_start_ready |=> i_start_valid && $stable(
      i_start
  ));

  // the unload answers nine cycles after its request, the request register included
  localparam int UNLOAD_LATENCY = 9;

  a_unload_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_unload_valid |-> ##UNLOAD_LATENCY o_unload_valid);

  a_unload_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_unload_valid |-> $past(
      i_unload_valid, UNLOAD_LATENCY
  ));

  // a load or schedule write follows the release of its buffer, never shares its cycle
  a_fill_after_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_valid |-> !(i_load_valid && i_load_buffer == i_release_buffer)
      && !(i_sched_valid && i_sched_buffer == i_release_buffer));
`endif

endmodule
