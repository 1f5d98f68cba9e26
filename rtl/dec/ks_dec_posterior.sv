module ks_dec_posterior
  import ks_pkg::*;
  import ks_dec_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_load_valid,
    input  logic                             i_load_buffer,
    input  column_t                          i_load_column,
    input  logic      [LANES-1:0][LLR_W-1:0] i_load_llr,
    input  logic                             i_read_valid,
    input  logic                             i_read_buffer,
    input  column_t                          i_read_column,
    output post_vec_t                        o_read_data,
    output shift_t                           o_read_rotation,
    input  logic                             i_commit_valid,
    input  logic                             i_commit_buffer,
    input  column_t                          i_commit_column,
    input  shift_t                           i_commit_shift,
    input  post_vec_t                        i_commit_data,
    output post_vec_t                        o_written_data,
    output shift_t                           o_written_rotation,
    input  logic                             i_unload_valid,
    input  logic                             i_unload_buffer,
    input  column_t                          i_unload_column,
    output logic      [LANES-1:0]            o_unload_hard,
    output shift_t                           o_unload_rotation
);

  localparam int COLUMN_ADDR_W = $clog2(NB_MAX);

  post_vec_t read_data       [2];
  shift_t    read_rotation   [2];
  post_vec_t written_data    [2];
  shift_t    written_rotation[2];
  logic      read_buffer_r;
  logic      unload_buffer_r;

  // Each buffer has its own posterior RAM and rotation state. A buffer is loaded, decoded or
  // unloaded, never two of these at once, so its ports need no arbitration.
  for (genvar b = 0; b < 2; b++) begin : g_buffers
    logic                          wr_en_r;
    logic      [COLUMN_ADDR_W-1:0] wr_addr_r;
    post_vec_t                     wr_data_r;
    shift_t                        wr_rotation_r;
    logic                          load;
    logic                          commit;
    logic                          decode_read;
    logic                          unload_read;
    logic                          rd_en;
    logic      [COLUMN_ADDR_W-1:0] rd_addr;
    logic      [ LANES*POST_W-1:0] read_bits;

    assign read_data[b] = post_vec_t'(read_bits);
    assign written_data[b] = wr_data_r;
    assign written_rotation[b] = wr_rotation_r;

    assign load = i_load_valid && i_load_buffer == (b != 0);
    assign commit = i_commit_valid && i_commit_buffer == (b != 0);
    assign decode_read = i_read_valid && i_read_buffer == (b != 0);
    assign unload_read = i_unload_valid && i_unload_buffer == (b != 0);
    assign rd_en = decode_read || unload_read;
    assign rd_addr = COLUMN_ADDR_W'(decode_read ? i_read_column : i_unload_column);

    // write registers
    always_ff @(posedge i_clk) begin
      if (load) begin
        wr_addr_r <= COLUMN_ADDR_W'(i_load_column);
        wr_rotation_r <= '0;
        for (int k = 0; k < LANES; k++) wr_data_r[k] <= post_t'(signed'(i_load_llr[k]));
      end else begin
        wr_addr_r <= COLUMN_ADDR_W'(i_commit_column);
        wr_rotation_r <= i_commit_shift;
        wr_data_r <= i_commit_data;
      end
      if (!i_rst_n) wr_en_r <= 1'b0;
      else wr_en_r <= load || commit;
    end

    ks_ram_1r1w #(
        .WIDTH(LANES * POST_W),
        .DEPTH(NB_MAX)
    ) u_posterior (
        .i_clk    (i_clk),
        .i_wr_en  (wr_en_r),
        .i_wr_addr(wr_addr_r),
        .i_wr_data(unsigned'(wr_data_r)),
        .i_rd_en  (rd_en),
        .i_rd_addr(rd_addr),
        .o_rd_data(read_bits)
    );

    ks_ram_1r1w #(
        .WIDTH(SHIFT_W),
        .DEPTH(NB_MAX)
    ) u_rotation (
        .i_clk    (i_clk),
        .i_wr_en  (wr_en_r),
        .i_wr_addr(wr_addr_r),
        .i_wr_data(wr_rotation_r),
        .i_rd_en  (rd_en),
        .i_rd_addr(rd_addr),
        .o_rd_data(read_rotation[b])
    );

`ifndef SYNTHESIS
    a_one_writer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(load && commit));

    a_one_reader :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(decode_read && unload_read));

    // a read in the cycle of the write to its column would return the old posterior
    a_read_after_commit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(rd_en && wr_en_r && rd_addr == wr_addr_r));
`endif
  end

  // read data of the buffer each port asked for
  always_ff @(posedge i_clk) begin
    read_buffer_r   <= i_read_buffer;
    unload_buffer_r <= i_unload_buffer;
  end

  assign o_read_data = read_data[read_buffer_r];
  assign o_read_rotation = read_rotation[read_buffer_r];

  for (genvar k = 0; k < LANES; k++) begin : g_hard
    assign o_unload_hard[k] = negative(read_data[unload_buffer_r][k]);
  end

  assign o_unload_rotation = read_rotation[unload_buffer_r];

  // A buffer being decoded takes no loads, so its write register holds the commit of the cycle
  // before, whether that commit was valid or not.
  assign o_written_data = written_data[i_commit_buffer];
  assign o_written_rotation = written_rotation[i_commit_buffer];

`ifndef SYNTHESIS
  a_ports_on_two_buffers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_valid && i_unload_valid |-> i_read_buffer != i_unload_buffer);

  a_columns_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_load_valid |-> i_load_column < column_t'(NB_MAX))
      and (i_read_valid |-> i_read_column < column_t'(NB_MAX))
      and (i_unload_valid |-> i_unload_column < column_t'(NB_MAX)));
`endif

endmodule
