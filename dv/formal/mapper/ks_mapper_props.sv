module ks_mapper_props
  import ks_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // load commands
    input logic    load_fire,
    input slot_t   load_slot,
    input column_t load_nb,

    // soft buffer read port
    input logic  rd_valid,
    input logic  rd_ready,
    input slot_t rd_slot,
    input logic  rd_answer,

    // load end
    input logic  load_end_valid,
    input slot_t load_end_slot
);

  localparam int COUNT_W = COL_W + 1;

  // reads taken and not yet answered by their data-valid strobe, and the load that runs
  logic  [COUNT_W-1:0] unanswered_r;
  logic                running_r;
  slot_t               running_slot_r;
  logic                rd_fire;

  assign rd_fire = rd_valid && rd_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unanswered_r <= '0;
      running_r    <= 1'b0;
    end else begin
      unanswered_r <= unanswered_r + COUNT_W'(rd_fire) - COUNT_W'(rd_answer);
      if (load_fire) running_r <= 1'b1;
      else if (load_end_valid) running_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_fire) running_slot_r <= load_slot;
  end

`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      m_load_data_requested : assume (!rd_answer || unanswered_r != '0);
      m_load_columns : assume (!load_fire || (load_nb > COL_W'(1) && int'(load_nb) <= NB_MAX));

      a_load_end_answered : assert (!load_end_valid || (unanswered_r == '0 && !rd_valid));
      a_load_end_slot : assert (!load_end_valid || (running_r && load_end_slot == running_slot_r));
      a_read_in_load : assert (!rd_valid || (running_r && rd_slot == running_slot_r));
      a_load_one_at_a_time : assert (!load_fire || !running_r || load_end_valid);
    end
  end
`else
  // the top's reset registers start at random values, so the checks wait for the first reset
  bit armed = 0;

  always @(posedge i_clk) if (!i_rst_n) armed <= 1;

  m_load_data_requested :
  assume property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
      rd_answer |-> unanswered_r != '0);
  m_load_columns :
  assume property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
      load_fire |-> load_nb > COL_W'(1) && int'(load_nb) <= NB_MAX);

  a_load_end_answered :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
      load_end_valid |-> unanswered_r == '0 && !rd_valid);
  a_load_end_slot :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
      load_end_valid |-> running_r && load_end_slot == running_slot_r);
  a_read_in_load :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
      rd_valid |-> running_r && rd_slot == running_slot_r);
  a_load_one_at_a_time :
  assert property (@(posedge i_clk) disable iff (!armed || !i_rst_n)
      load_fire |-> !running_r || load_end_valid);
`endif

endmodule
