module ks_seq_regs
  import ks_pkg::*;
  import ks_seq_pkg::*;
#(
    parameter  int FLASH_CREDITS = 32,
    localparam int CREDIT_W      = $clog2(FLASH_CREDITS + 1),
    localparam int RECIPE_ADDR_W = RECIPE_W + 3
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  csr_req_t                     i_csr_req,
    output csr_rsp_t                     o_csr_rsp,
    output logic     [      RECIPES-1:0] o_recipe_valid,
    input  logic                         i_recipe_rd_en,
    input  logic     [RECIPE_ADDR_W-1:0] i_recipe_rd_addr,
    output recipe_entry_t                o_recipe_rd_data,
    output class_t                       o_die_class     [DIES],
    input  logic                         i_track_valid,
    input  track_change_t                i_track_change,
    output offset_t                      o_tracked       [DIE_CLASSES],
    output logic                         o_track_enable,
    output logic                         o_unblock_valid,
    output die_t                         o_unblock_die,
    input  logic                         i_unblock_done,
    input  logic     [     CREDIT_W-1:0] i_credits,
    input  logic                         i_late,
    input  logic                         i_expired,
    input  logic                         i_miscorrection,
    input  logic     [         DIES-1:0] i_blocked
);

  localparam int RECIPE_ENTRIES = RECIPES * 8;

  localparam logic [9:0] ADDR_RECIPE_VALID = 10'h000;
  localparam logic [9:0] ADDR_RECIPE_SELECT = 10'h001;
  localparam logic [9:0] ADDR_RECIPE_DATA = 10'h002;
  localparam logic [9:0] ADDR_DIE_UNBLOCK = 10'h004;
  localparam logic [9:0] ADDR_FLASH_CREDITS = 10'h005;
  localparam logic [9:0] ADDR_LATE_RESPONSES = 10'h006;
  localparam logic [9:0] ADDR_TIMEOUTS = 10'h007;
  localparam logic [9:0] ADDR_MISCORRECTIONS = 10'h008;
  localparam logic [9:0] ADDR_BLOCKED_DIES = 10'h009;

  typedef enum logic [1:0] {
    ACCESS_IDLE        = 2'd0,
    ACCESS_RECIPE_READ = 2'd1,
    ACCESS_RECIPE_DATA = 2'd2,
    ACCESS_UNBLOCK     = 2'd3
  } access_state_e;

  access_state_e                      access_r;
  access_state_e                      access_nxt;
  logic                               ack_nxt;
  logic                               error_nxt;
  logic          [              31:0] rdata_nxt;

  logic          [       RECIPES-1:0] recipe_valid_r;
  logic          [      RECIPE_W-1:0] select_recipe_r;
  logic          [               2:0] select_pass_r;
  logic          [RECIPE_ENTRIES-1:0] entry_written_r;
  class_t                             die_class_r           [DIES];
  offset_t                            tracked_r             [DIE_CLASSES];
  logic                               track_enable_r;
  die_t                               unblock_die_r;
  logic          [              31:0] late_count_r;
  logic          [              31:0] timeout_count_r;
  logic          [              31:0] miscorrection_count_r;
  logic          [          DIES-1:0] blocked_r;
  logic          [           DIE_W:0] blocked_count;
  logic          [           DIE_W:0] blocked_count_r;

  logic          [               9:0] offset;
  logic                               selected;
  logic                               accept;
  logic                               write;
  logic                               die_class_hit;
  die_t                               die_class_index;
  logic          [ RECIPE_ADDR_W-1:0] select_addr;
  logic                               recipe_write;
  logic                               csr_read;
  logic          [ RECIPE_ADDR_W-1:0] read_addr;
  logic          [ RECIPE_ADDR_W-1:0] read_addr_r;
  recipe_entry_t                      ram_rdata;

  assign offset = i_csr_req.addr[11:2];
  assign write = i_csr_req.write;
  assign selected = i_csr_req.addr[CSR_ADDR_W-1-:4] == REGION_SEQ;
  assign die_class_hit = offset[9:7] == 3'b001;
  assign die_class_index = die_t'(offset[6:0]);
  assign select_addr = {select_recipe_r, select_pass_r};
  assign recipe_write = accept && write && offset == ADDR_RECIPE_DATA;

  // the engine reads the recipe table first, a register read takes a free cycle
  assign csr_read = access_r == ACCESS_RECIPE_READ && !i_recipe_rd_en;
  assign read_addr = i_recipe_rd_en ? i_recipe_rd_addr : select_addr;

  ks_ram_1r1w #(
      .WIDTH($bits(recipe_entry_t)),
      .DEPTH(RECIPE_ENTRIES)
  ) recipes (
      .i_clk    (i_clk),
      .i_wr_en  (recipe_write),
      .i_wr_addr(select_addr),
      .i_wr_data(recipe_entry_t'(i_csr_req.wdata[$bits(recipe_entry_t)-1:0])),
      .i_rd_en  (i_recipe_rd_en || csr_read),
      .i_rd_addr(read_addr),
      .o_rd_data(ram_rdata)
  );

  // Entries never written since reset read as zero, which is their reset value.
  always_ff @(posedge i_clk) begin
    if (i_recipe_rd_en || csr_read) read_addr_r <= read_addr;
  end

  assign o_recipe_rd_data = entry_written_r[read_addr_r] ? ram_rdata : '0;

  // register access
  always_comb begin
    access_nxt = access_r;
    ack_nxt    = 1'b0;
    error_nxt  = 1'b0;
    rdata_nxt  = '0;
    case (access_r)
      ACCESS_IDLE: begin
        if (accept) begin
          ack_nxt = 1'b1;
          if (die_class_hit) begin
            rdata_nxt = 32'(die_class_r[die_class_index]);
          end else begin
            case (offset)
              ADDR_RECIPE_VALID:   rdata_nxt = 32'(recipe_valid_r);
              ADDR_RECIPE_SELECT:  rdata_nxt = 32'({select_pass_r, select_recipe_r});
              ADDR_RECIPE_DATA: begin
                if (!write) begin
                  ack_nxt    = 1'b0;
                  access_nxt = ACCESS_RECIPE_READ;
                end
              end
              ADDR_DIE_UNBLOCK: begin
                if (write) begin
                  ack_nxt    = 1'b0;
                  access_nxt = ACCESS_UNBLOCK;
                end
              end
              ADDR_FLASH_CREDITS:  rdata_nxt = 32'(i_credits);
              ADDR_LATE_RESPONSES: rdata_nxt = late_count_r;
              ADDR_TIMEOUTS:       rdata_nxt = timeout_count_r;
              ADDR_MISCORRECTIONS: rdata_nxt = miscorrection_count_r;
              ADDR_BLOCKED_DIES:   rdata_nxt = 32'(blocked_count_r);
              default:             error_nxt = 1'b1;
            endcase
          end
        end
      end
      ACCESS_RECIPE_READ: begin
        if (csr_read) access_nxt = ACCESS_RECIPE_DATA;
      end
      ACCESS_RECIPE_DATA: begin
        ack_nxt    = 1'b1;
        rdata_nxt  = 32'(o_recipe_rd_data);
        access_nxt = ACCESS_IDLE;
      end
      ACCESS_UNBLOCK: begin
        if (i_unblock_done) begin
          ack_nxt    = 1'b1;
          access_nxt = ACCESS_IDLE;
        end
      end
      default: access_nxt = ACCESS_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) access_r <= ACCESS_IDLE;
    else access_r <= access_nxt;
  end

  ks_csr_slave csr_slave (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_csr_req (i_csr_req),
      .o_csr_rsp (o_csr_rsp),
      .i_selected(selected),
      .i_ready   (access_r == ACCESS_IDLE),
      .o_access  (accept),
      .i_respond (ack_nxt),
      .i_error   (error_nxt),
      .i_rdata   (rdata_nxt)
  );

  // writable registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recipe_valid_r  <= RECIPES'(1);
      select_recipe_r <= '0;
      select_pass_r   <= '0;
      entry_written_r <= '0;
      unblock_die_r   <= '0;
      for (int d = 0; d < DIES; d++) die_class_r[d] <= '0;
    end else if (accept && write) begin
      if (die_class_hit) die_class_r[die_class_index] <= class_t'(i_csr_req.wdata);
      case (offset)
        ADDR_RECIPE_VALID: recipe_valid_r <= i_csr_req.wdata[RECIPES-1:0];
        ADDR_RECIPE_SELECT: begin
          select_recipe_r <= i_csr_req.wdata[RECIPE_W-1:0];
          select_pass_r   <= i_csr_req.wdata[6:4];
        end
        ADDR_RECIPE_DATA: entry_written_r[select_addr] <= 1'b1;
        ADDR_DIE_UNBLOCK: unblock_die_r <= die_t'(i_csr_req.wdata);
        default: ;
      endcase
    end
  end

  assign o_recipe_valid  = recipe_valid_r;
  assign o_die_class     = die_class_r;
  assign o_unblock_valid = access_r == ACCESS_UNBLOCK;
  assign o_unblock_die   = unblock_die_r;

  // mirror of the tracked offsets and their enable
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_enable_r <= 1'b0;
      for (int c = 0; c < DIE_CLASSES; c++) tracked_r[c] <= '0;
    end else if (i_track_valid) begin
      if (i_track_change.enable) track_enable_r <= unsigned'(i_track_change.value[0]);
      else tracked_r[i_track_change.class_id] <= i_track_change.value;
    end
  end

  assign o_tracked      = tracked_r;
  assign o_track_enable = track_enable_r;

  // counters
  ks_popcount #(
      .WIDTH(DIES)
  ) blocked_dies (
      .i_bits (blocked_r),
      .o_count(blocked_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_count_r          <= '0;
      timeout_count_r       <= '0;
      miscorrection_count_r <= '0;
      blocked_r             <= '0;
      blocked_count_r       <= '0;
    end else begin
      if (i_late) late_count_r <= late_count_r + 1'b1;
      if (i_expired) timeout_count_r <= timeout_count_r + 1'b1;
      if (i_miscorrection) miscorrection_count_r <= miscorrection_count_r + 1'b1;
      blocked_r       <= i_blocked;
      blocked_count_r <= blocked_count;
    end
  end

`ifndef SYNTHESIS
  a_mirror_offset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_track_valid && !i_track_change.enable
      |=> tracked_r[$past(i_track_change.class_id)] == $past(i_track_change.value));
  a_mirror_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_track_valid && i_track_change.enable |=> track_enable_r == unsigned'($past(i_track_change.value[0])));
  a_mirror_enable_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && !(i_track_valid && i_track_change.enable) |=> $stable(track_enable_r));
`endif

endmodule
