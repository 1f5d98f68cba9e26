module ks_dec_forward
  import ks_pkg::*;
  import ks_dec_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_flush,
    input  logic      i_read_valid,
    input  forward_e  i_read_forward,
    input  post_vec_t i_stage4_data,
    input  shift_t    i_stage4_shift,
    input  post_vec_t i_stage5_data,
    input  shift_t    i_stage5_shift,
    input  post_vec_t i_stage6_data,
    input  shift_t    i_stage6_shift,
    input  post_vec_t i_stage7_data,
    input  shift_t    i_stage7_shift,
    input  post_vec_t i_ram_data,
    input  shift_t    i_ram_rotation,
    output post_vec_t o_data,
    output shift_t    o_rotation
);

  // A read sees its writer two stages further on at I2 than at issue. A writer at W2 is taken
  // straight from W4 in I2. Later writers are captured in I1, because W3 is the new-posterior
  // stage and has no room for another load.
  post_vec_t captured_data_r;
  shift_t    captured_shift_r;
  logic      direct_r         [GROUPS];
  logic      from_ram_r       [GROUPS];
  logic      direct_shift_r;
  logic      ram_shift_r;

  always_ff @(posedge i_clk) begin
    case (i_read_forward)
      FORWARD_W3: begin
        captured_data_r  <= i_stage4_data;
        captured_shift_r <= i_stage4_shift;
      end
      FORWARD_W4: begin
        captured_data_r  <= i_stage5_data;
        captured_shift_r <= i_stage5_shift;
      end
      FORWARD_W5: begin
        captured_data_r  <= i_stage6_data;
        captured_shift_r <= i_stage6_shift;
      end
      FORWARD_W6: begin
        captured_data_r  <= i_stage7_data;
        captured_shift_r <= i_stage7_shift;
      end
      default: ;
    endcase
  end

  // source of each lane group in I2
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      for (int g = 0; g < GROUPS; g++) begin
        direct_r[g]   <= 1'b0;
        from_ram_r[g] <= 1'b1;
      end
      direct_shift_r <= 1'b0;
      ram_shift_r <= 1'b1;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        direct_r[g]   <= i_read_valid && i_read_forward == FORWARD_W2;
        from_ram_r[g] <= !i_read_valid || i_read_forward == FORWARD_NONE;
      end
      direct_shift_r <= i_read_valid && i_read_forward == FORWARD_W2;
      ram_shift_r <= !i_read_valid || i_read_forward == FORWARD_NONE;
    end
  end

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      if (from_ram_r[k/GROUP_LANES]) o_data[k] = i_ram_data[k];
      else if (direct_r[k/GROUP_LANES]) o_data[k] = i_stage4_data[k];
      else o_data[k] = captured_data_r[k];
    end
    if (ram_shift_r) o_rotation = i_ram_rotation;
    else if (direct_shift_r) o_rotation = i_stage4_shift;
    else o_rotation = captured_shift_r;
  end

`ifndef SYNTHESIS
  a_group_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      direct_r[GROUPS-1] == direct_shift_r && from_ram_r[GROUPS-1] == ram_shift_r);

  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(direct_shift_r && ram_shift_r));
`endif

endmodule
