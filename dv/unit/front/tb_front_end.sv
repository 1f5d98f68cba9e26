module tb_front_end #(
    parameter int    NUM_TAGS  = 128,
    parameter int    NUM_CORES = 4,
    parameter int    NUM_PORTS = 4,
    parameter int    NUM_SLOTS = 16,
    parameter string NAME      = "tb_front_end"
);
  import ks_pkg::*;

  localparam int WATCHDOG = 400000;
  localparam int WAIT_LIMIT = 20000;
  localparam logic [63:0] SQ_BASE = 64'h0000_0012_FFFF_FF40;
  localparam logic [63:0] CQ_BASE = 64'h0000_00AB_FFFF_FFC0;
  localparam int SQ_LOG2 = 3;
  localparam int CQ_LOG2 = 2;

  // register offsets, from the register table of the specification
  localparam logic [15:0] ID = 16'h000;
  localparam logic [15:0] BUILD = 16'h004;
  localparam logic [15:0] CTRL = 16'h008;
  localparam logic [15:0] STATUS = 16'h00C;
  localparam logic [15:0] IRQ_STATUS = 16'h010;
  localparam logic [15:0] IRQ_ENABLE = 16'h014;
  localparam logic [15:0] FETCH_ERR_INDEX = 16'h018;
  localparam logic [15:0] HALT_CLEAR = 16'h01C;
  localparam logic [15:0] SQ_BASE_LO = 16'h020;
  localparam logic [15:0] SQ_BASE_HI = 16'h024;
  localparam logic [15:0] SQ_SIZE = 16'h028;
  localparam logic [15:0] SQ_TAIL = 16'h02C;
  localparam logic [15:0] SQ_HEAD = 16'h030;
  localparam logic [15:0] CQ_BASE_LO = 16'h040;
  localparam logic [15:0] CQ_BASE_HI = 16'h044;
  localparam logic [15:0] CQ_SIZE = 16'h048;
  localparam logic [15:0] CQ_HEAD = 16'h04C;
  localparam logic [15:0] CQ_TAIL = 16'h050;
  localparam logic [15:0] CQ_PHASE = 16'h054;
  localparam logic [15:0] ITER_DEFAULT = 16'h060;
  localparam logic [15:0] ITER_MAX = 16'h064;
  localparam logic [15:0] TIMEOUT = 16'h068;
  localparam logic [15:0] ERASED_THRESHOLD = 16'h070;
  localparam logic [15:0] GARBAGE_THRESHOLD = 16'h074;
  localparam logic [15:0] WEIGHT_THRESHOLD1 = 16'h078;
  localparam logic [15:0] WEIGHT_THRESHOLD2 = 16'h07C;
  localparam logic [15:0] WEIGHT_THRESHOLD3 = 16'h080;
  localparam logic [15:0] JOBS_ACCEPTED = 16'h090;
  localparam logic [15:0] JOBS_REJECTED = 16'h094;
  localparam logic [15:0] JOBS_COMPLETED = 16'h098;

  localparam logic [1:0] OKAY = 2'd0;
  localparam logic [1:0] EXOKAY = 2'd1;
  localparam logic [1:0] SLVERR = 2'd2;

  // interrupt bits
  localparam int IRQ_COMPLETION = 0;
  localparam int IRQ_FETCH_ERROR = 1;
  localparam int IRQ_COMPLETION_ERROR = 2;
  localparam int IRQ_CODE_COMMIT = 3;
  localparam int IRQ_CALIBRATION = 4;

  typedef struct {
    int          serial;
    int          index;
    logic [15:0] tag;
    logic [7:0]  code;
    logic [7:0]  recipe;
    logic [7:0]  passes;
    logic [7:0]  iterations;
    logic [7:0]  a_channel;
    logic [7:0]  a_die;
    logic [15:0] a_block;
    logic [15:0] a_page;
    logic [7:0]  b_channel;
    logic [7:0]  b_die;
    logic [15:0] b_block;
    logic [15:0] b_page;
    logic [63:0] dest;
    int          cause;
    bit          hold;
  } descriptor_s;

  typedef struct {
    descriptor_s desc;
    int          version;
    int          budget;
  } expected_job_s;

  typedef struct {
    int          tag;
    bit          hold;
    int          due;
    int          code;
    int          version;
  } flight_s;

  typedef struct {
    logic [255:0] beat;
    int           sent;
    int           tag;
  } expected_entry_s;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "%s: watchdog at cycle %0d", NAME, cycle);
  end

  task automatic fail(input string message);
    $error("%s", message);
    errors++;
  endtask

  // DUT
  logic                    csr_awvalid = 1'b0;
  logic                    csr_awready;
  logic [CSR_ADDR_W-1:0]   csr_awaddr = '0;
  logic                    csr_wvalid = 1'b0;
  logic                    csr_wready;
  logic [CSR_DATA_W-1:0]   csr_wdata = '0;
  logic [CSR_DATA_W/8-1:0] csr_wstrb = '1;
  logic                    csr_bvalid;
  logic                    csr_bready = 1'b0;
  logic [1:0]              csr_bresp;
  logic                    csr_arvalid = 1'b0;
  logic                    csr_arready;
  logic [CSR_ADDR_W-1:0]   csr_araddr = '0;
  logic                    csr_rvalid;
  logic                    csr_rready = 1'b0;
  logic [CSR_DATA_W-1:0]   csr_rdata;
  logic [1:0]              csr_rresp;
  csr_req_t                bus_req;
  csr_rsp_t                bus_rsp = '0;
  config_t                 config_regs;
  logic                    rd_addr_valid;
  logic                    rd_addr_ready = 1'b0;
  axi_addr_t               rd_addr;
  logic                    rd_data_valid = 1'b0;
  logic                    rd_data_ready;
  axi_rdata_t              rd_data = '0;
  logic                    wr_addr_valid;
  logic                    wr_addr_ready = 1'b0;
  axi_addr_t               wr_addr;
  logic                    wr_data_valid;
  logic                    wr_data_ready = 1'b0;
  axi_wdata_t              wr_data;
  logic                    wr_resp_valid = 1'b0;
  logic                    wr_resp_ready;
  logic [1:0]              wr_resp = '0;
  logic                    job_valid;
  logic                    job_ready = 1'b0;
  job_t                    job;
  logic                    cpl_valid = 1'b0;
  logic                    cpl_ready;
  completion_t             cpl = '0;
  logic                    code_valid [NUM_CODES];
  version_t                code_version [NUM_CODES];
  logic                    bind_valid;
  code_id_t                bind_code;
  version_t                bind_version;
  logic                    release_valid;
  code_id_t                release_code;
  version_t                release_version;
  logic [RECIPES-1:0]      recipe_valid = 16'h0001;
  logic [3:0]              event_irq = '0;
  logic                    irq;

  ks_front_end #(
      .NUM_TAGS (NUM_TAGS),
      .NUM_CORES(NUM_CORES),
      .NUM_PORTS(NUM_PORTS),
      .NUM_SLOTS(NUM_SLOTS)
  ) dut (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_csr_awvalid         (csr_awvalid),
      .o_csr_awready         (csr_awready),
      .i_csr_awaddr          (csr_awaddr),
      .i_csr_wvalid          (csr_wvalid),
      .o_csr_wready          (csr_wready),
      .i_csr_wdata           (csr_wdata),
      .i_csr_wstrb           (csr_wstrb),
      .o_csr_bvalid          (csr_bvalid),
      .i_csr_bready          (csr_bready),
      .o_csr_bresp           (csr_bresp),
      .i_csr_arvalid         (csr_arvalid),
      .o_csr_arready         (csr_arready),
      .i_csr_araddr          (csr_araddr),
      .o_csr_rvalid          (csr_rvalid),
      .i_csr_rready          (csr_rready),
      .o_csr_rdata           (csr_rdata),
      .o_csr_rresp           (csr_rresp),
      .o_csr_req             (bus_req),
      .i_csr_rsp             (bus_rsp),
      .o_config              (config_regs),
      .o_rd_addr_valid       (rd_addr_valid),
      .i_rd_addr_ready       (rd_addr_ready),
      .o_rd_addr             (rd_addr),
      .i_rd_data_valid       (rd_data_valid),
      .o_rd_data_ready       (rd_data_ready),
      .i_rd_data             (rd_data),
      .o_wr_addr_valid       (wr_addr_valid),
      .i_wr_addr_ready       (wr_addr_ready),
      .o_wr_addr             (wr_addr),
      .o_wr_data_valid       (wr_data_valid),
      .i_wr_data_ready       (wr_data_ready),
      .o_wr_data             (wr_data),
      .i_wr_resp_valid       (wr_resp_valid),
      .o_wr_resp_ready       (wr_resp_ready),
      .i_wr_resp             (wr_resp),
      .o_job_valid           (job_valid),
      .i_job_ready           (job_ready),
      .o_job                 (job),
      .i_cpl_valid           (cpl_valid),
      .o_cpl_ready           (cpl_ready),
      .i_cpl                 (cpl),
      .i_code_current_valid  (code_valid),
      .i_code_current_version(code_version),
      .o_code_bind_valid     (bind_valid),
      .o_code_bind_code      (bind_code),
      .o_code_bind_version   (bind_version),
      .o_code_release_valid  (release_valid),
      .o_code_release_code   (release_code),
      .o_code_release_version(release_version),
      .i_recipe_valid        (recipe_valid),
      .i_event_irq           (event_irq),
      .o_irq                 (irq)
  );

  initial begin
    for (int c = 0; c < NUM_CODES; c++) begin
      code_valid[c] = 1'b0;
      code_version[c] = '0;
    end
  end

  // outputs stay quiet in reset
  always @(posedge clk) begin
    if (!rst_n && (csr_awready || csr_wready || csr_arready || csr_bvalid || csr_rvalid ||
                   bus_req.valid || rd_addr_valid || rd_data_ready || wr_addr_valid ||
                   wr_data_valid || wr_resp_ready || job_valid || cpl_ready || bind_valid ||
                   release_valid || irq))
      fail("a ready, valid or pulse output is high in reset");
  end

  // register access

  // the register port is taken in the order it was asked for
  int ticket_next = 0;
  int ticket_serving = 0;

  task automatic csr_acquire();
    int ticket;
    ticket = ticket_next++;
    while (ticket != ticket_serving) @(negedge clk);
  endtask

  task automatic csr_release();
    ticket_serving++;
  endtask

  task automatic csr_write(input logic [15:0] addr, input logic [31:0] data,
                           output logic [1:0] resp);
    int aw_delay;
    int w_delay;
    bit aw_done;
    bit w_done;
    csr_acquire();
    aw_delay = $urandom_range(0, 2);
    w_delay = $urandom_range(0, 2);
    aw_done = 1'b0;
    w_done = 1'b0;
    while (!aw_done || !w_done) begin
      @(negedge clk);
      if (!aw_done && aw_delay == 0) begin
        csr_awvalid = 1'b1;
        csr_awaddr = addr;
      end else begin
        csr_awvalid = 1'b0;
        if (aw_delay > 0) aw_delay--;
      end
      if (!w_done && w_delay == 0) begin
        csr_wvalid = 1'b1;
        csr_wdata = data;
        csr_wstrb = 4'(($urandom_range(1) == 0) ? 4'hF : $urandom);
      end else begin
        csr_wvalid = 1'b0;
        if (w_delay > 0) w_delay--;
      end
      @(posedge clk);
      if (csr_awvalid && csr_awready) aw_done = 1'b1;
      if (csr_wvalid && csr_wready) w_done = 1'b1;
    end
    @(negedge clk);
    csr_awvalid = 1'b0;
    csr_wvalid = 1'b0;
    do begin
      csr_bready = $urandom_range(99) < 60;
      @(posedge clk);
      if (!rst_n) begin
        resp = 2'bxx;
        break;
      end
      if (csr_bvalid && csr_bready) break;
      @(negedge clk);
    end while (1);
    resp = csr_bresp;
    @(negedge clk);
    csr_bready = 1'b0;
    csr_release();
  endtask

  task automatic csr_read(input logic [15:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    csr_acquire();
    @(negedge clk);
    csr_arvalid = 1'b1;
    csr_araddr = addr;
    do @(posedge clk); while (!csr_arready);
    @(negedge clk);
    csr_arvalid = 1'b0;
    do begin
      csr_rready = $urandom_range(99) < 60;
      @(posedge clk);
      if (csr_rvalid && csr_rready) break;
      @(negedge clk);
    end while (1);
    data = csr_rdata;
    resp = csr_rresp;
    @(negedge clk);
    csr_rready = 1'b0;
    csr_release();
  endtask

  task automatic write_expect(input logic [15:0] addr, input logic [31:0] data,
                              input logic [1:0] expected);
    logic [1:0] resp;
    csr_write(addr, data, resp);
    if (resp !== expected)
      fail($sformatf("write of %h to %h: resp %0d, expected %0d", data, addr, resp, expected));
  endtask

  task automatic read_expect(input logic [15:0] addr, input logic [31:0] expected,
                             input logic [1:0] expected_resp = OKAY);
    logic [31:0] data;
    logic [1:0]  resp;
    csr_read(addr, data, resp);
    if (data !== expected || resp !== expected_resp)
      fail($sformatf("read of %h: %h resp %0d, expected %h resp %0d", addr, data, resp,
                     expected, expected_resp));
  endtask

  task automatic read_value(input logic [15:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    csr_read(addr, data, resp);
    if (resp !== OKAY) fail($sformatf("read of %h: resp %0d", addr, resp));
  endtask

  // other units on the register bus: regions 0x1 to 0x5 answer, any other region errs

  typedef struct {
    logic        write;
    logic [15:0] addr;
    logic [31:0] wdata;
  } bus_access_s;

  bus_access_s bus_seen[$];
  int          bus_delay = 0;
  int          bus_delay_fixed = 0;
  bit          bus_acked = 1'b0;
  csr_req_t    bus_req_held;
  bit          bus_waiting = 1'b0;

  function automatic logic [31:0] bus_read_data(input logic [15:0] addr);
    return {addr, ~addr} ^ 32'h5A5A_0F0F;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (bus_waiting && (!bus_req.valid || bus_req.write !== bus_req_held.write ||
                          bus_req.addr !== bus_req_held.addr ||
                          (bus_req.write && bus_req.wdata !== bus_req_held.wdata)))
        fail("register bus request dropped or changed before its ack");
      if (bus_acked && bus_req.valid) fail("register bus request held after its ack");
      bus_waiting <= bus_req.valid && !bus_rsp.ack;
      bus_req_held <= bus_req;
      bus_acked <= bus_rsp.ack;
      if (bus_req.valid && bus_rsp.ack) bus_seen.push_back('{bus_req.write, bus_req.addr,
                                                               bus_req.wdata});
    end else begin
      bus_waiting <= 1'b0;
      bus_acked <= 1'b0;
    end
  end

  always @(negedge clk) begin
    bus_rsp = '0;
    if (rst_n && bus_req.valid && !bus_acked) begin
      if (bus_delay == 0) bus_delay = bus_delay_fixed > 0 ? bus_delay_fixed : $urandom_range(1, 5);
      bus_delay--;
      if (bus_delay == 0) begin
        bus_rsp.ack = 1'b1;
        bus_rsp.error = bus_req.addr[15:12] > 4'h5 || bus_req.addr == 16'h1FFC;
        bus_rsp.rdata = (bus_req.write || bus_rsp.error) ? '0 : bus_read_data(bus_req.addr);
      end
    end else begin
      bus_delay = 0;
    end
  end

  // host memory, as seen by the read client and write client 0

  logic [255:0] memory[longint unsigned];
  longint unsigned read_fail_once[$];
  bit write_fail_next = 1'b0;
  logic [1:0] read_exokay_beats = 2'b00;
  int read_percent = 70;
  bit read_hold = 1'b0;
  int read_allow = -1;
  int arrivals = 0;
  int read_latency_max = 40;

  typedef struct {
    longint unsigned addr;
    int              due;
    bit              fail;
  } read_request_s;

  read_request_s read_requests[$];
  int read_beat = 0;
  int placed_at[int];
  int arrival_of[int];
  int reads_issued = 0;

  function automatic int sq_index_of(input longint unsigned addr);
    return int'((addr - SQ_BASE) / 64);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (!rd_data_ready) fail("descriptor read data not accepted");
      if (rd_addr_valid && rd_addr_ready) begin
        bit fail_now;
        fail_now = 1'b0;
        if (rd_addr.len != 8'd1 || rd_addr.addr[5:0] != 0 || rd_addr.addr < SQ_BASE ||
            rd_addr.addr >= SQ_BASE + 64 * (1 << SQ_LOG2))
          fail($sformatf("descriptor read of %0d beats at %h", rd_addr.len + 1, rd_addr.addr));
        foreach (read_fail_once[i]) begin
          if (read_fail_once[i] == rd_addr.addr) begin
            fail_now = 1'b1;
            read_fail_once.delete(i);
            break;
          end
        end
        read_requests.push_back('{rd_addr.addr, cycle + $urandom_range(1, read_latency_max),
                                  fail_now});
        reads_issued++;
      end
      // the newest descriptor placed at an index is the one read, since a slot is reused only
      // after the head has passed it
      if (rd_data_valid && rd_data.last) begin
        arrival_of[placed_at[sq_index_of(read_requests[0].addr)]] = cycle;
        arrivals++;
      end
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      rd_addr_ready = 1'b0;
      rd_data_valid = 1'b0;
      read_requests.delete();
      read_beat = 0;
    end else begin
      if (rd_data_valid) begin
        if (read_beat == 1) begin
          void'(read_requests.pop_front());
          read_beat = 0;
          if (read_allow > 0) read_allow--;
        end else begin
          read_beat = 1;
        end
      end
      rd_addr_ready = $urandom_range(99) < read_percent;
      rd_data_valid = 1'b0;
      if (read_requests.size() != 0 && read_requests[0].due <= cycle && !read_hold &&
          read_allow != 0 && $urandom_range(99) < 80) begin
        longint unsigned addr;
        addr = read_requests[0].addr + 32 * read_beat;
        rd_data_valid = 1'b1;
        rd_data.data = memory.exists(addr) ? memory[addr] : '0;
        if (read_requests[0].fail && ($urandom_range(1) == 0 || read_beat == 1))
          rd_data.resp = SLVERR;
        else rd_data.resp = read_exokay_beats[read_beat] ? EXOKAY : OKAY;
        rd_data.last = read_beat == 1;
      end
    end
  end

  // completion writes
  typedef struct {
    longint unsigned addr;
    logic [255:0]    data;
    int              due;
    bit              fail;
    int              ring;
  } write_request_s;

  // a failed entry issued before the last ring move is written as the next entry of the new ring
  typedef struct {
    longint unsigned addr;
    logic [255:0]    data;
    bit              moved;
  } failed_write_s;

  longint unsigned write_addresses[$];
  logic [255:0]    write_beats[$];
  write_request_s  write_responses[$];
  int              writes_issued = 0;
  int              writes_answered = 0;
  int              write_percent = 70;
  bit              write_exokay = 1'b0;
  bit              occupied[int];
  bit              write_response_hold = 1'b0;
  failed_write_s   failed_writes[$];
  bit              retry_open = 1'b0;
  int              relocated_writes = 0;
  bit              relocated_tag[int];
  longint unsigned cq_base = CQ_BASE;
  int              cq_ring = 0;
  int              cq_next_index = 0;
  bit              cq_write_phase = 1'b1;
  int              cq_size = 1 << CQ_LOG2;
  int              releases_seen = 0;
  int              completions_sent = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (!wr_resp_ready) fail("completion write response not accepted");
      if (wr_addr_valid && wr_addr_ready) begin
        if (wr_addr.len != 8'd0 || wr_addr.addr[4:0] != 0 || wr_addr.addr < cq_base ||
            wr_addr.addr >= cq_base + 32 * cq_size)
          fail($sformatf("completion write of %0d beats at %h", wr_addr.len + 1,
                         wr_addr.addr));
        write_addresses.push_back(wr_addr.addr);
        writes_issued++;
      end
      if (wr_data_valid && wr_data_ready) begin
        if (wr_data.strb !== '1 || wr_data.last !== 1'b1) fail("completion beat not whole");
        write_beats.push_back(wr_data.data);
      end
      while (write_addresses.size() != 0 && write_beats.size() != 0) begin
        write_request_s request;
        int index;
        request.addr = write_addresses.pop_front();
        request.data = write_beats.pop_front();
        request.due = cycle + $urandom_range(1, 30);
        request.fail = write_fail_next;
        request.ring = cq_ring;
        write_fail_next = 1'b0;
        index = int'((request.addr - cq_base) / 32);
        // writes issued before the halt can still be taken after the failed response
        if (failed_writes.size() != 0 && retry_open && !failed_writes[0].moved) begin
          if (request.addr != failed_writes[0].addr)
            fail($sformatf("completion written at index %0d before the failed one", index));
          else if (request.data !== failed_writes[0].data)
            fail("retried completion differs from the failed one");
          void'(failed_writes.pop_front());
          if (failed_writes.size() == 0) retry_open = 1'b0;
        end else begin
          if (index != cq_next_index)
            fail($sformatf("completion written at index %0d, expected %0d", index,
                           cq_next_index));
          if (request.data[24] !== cq_write_phase)
            fail($sformatf("completion at index %0d carries phase %b", index, request.data[24]));
          if (request.data[31:25] !== '0) fail("phase byte bits 7:1 not zero");
          if (failed_writes.size() != 0 && retry_open) begin
            logic [255:0] expected;
            expected = failed_writes[0].data;
            expected[24] = cq_write_phase;
            if (request.data !== expected)
              fail($sformatf("completion at index %0d is not the failed one of the old ring",
                             index));
            relocated_writes++;
            void'(failed_writes.pop_front());
            if (failed_writes.size() == 0) retry_open = 1'b0;
          end
          cq_next_index = (cq_next_index + 1) % cq_size;
          if (cq_next_index == 0) cq_write_phase = !cq_write_phase;
        end
        write_responses.push_back(request);
      end
      if (wr_resp_valid) begin
        write_request_s request;
        int index;
        request = write_responses.pop_front();
        index = int'((request.addr - cq_base) / 32);
        writes_answered++;
        if (!wr_resp[1]) begin
          if (request.ring == cq_ring) begin
            if (occupied.exists(index) && occupied[index])
              fail($sformatf("completion at index %0d overwrote an unread entry", index));
            occupied[index] = 1'b1;
            if (occupancy() > cq_size - 1)
              fail("completion ring holds more than size - 1 entries");
          end
          memory[request.addr] = request.data;
        end else begin
          failed_writes.push_back('{request.addr, request.data, request.ring != cq_ring});
          if (request.ring != cq_ring) relocated_tag[int'(request.data[15:0])] = 1'b1;
        end
      end
    end
  end

  function automatic int occupancy();
    int count;
    count = 0;
    foreach (occupied[i]) if (occupied[i]) count++;
    return count;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      wr_addr_ready = 1'b0;
      wr_data_ready = 1'b0;
      wr_resp_valid = 1'b0;
      write_addresses.delete();
      write_beats.delete();
      write_responses.delete();
    end else begin
      wr_addr_ready = $urandom_range(99) < write_percent;
      wr_data_ready = $urandom_range(99) < write_percent;
      wr_resp_valid = 1'b0;
      if (write_responses.size() != 0 && write_responses[0].due <= cycle &&
          !write_response_hold && $urandom_range(99) < 70) begin
        wr_resp_valid = 1'b1;
        if (write_responses[0].fail) wr_resp = SLVERR;
        else wr_resp = write_exokay ? EXOKAY : OKAY;
      end
    end
  end

  // sequencer and code table

  expected_job_s expected_jobs[$];
  flight_s       in_flight[$];
  expected_entry_s expected_completions[$];
  int            bind_queue[$];
  int            job_ready_percent = 70;
  int            completion_delay_max = 200;
  bit            sequencer_on = 1'b1;
  int            binds[NUM_CODES][NUM_VERSIONS];
  int            jobs_seen = 0;
  int            release_order[$];

  // version changes of each code, so a job can be checked against the versions current while its
  // descriptor waited for its check
  int  version_cycle[NUM_CODES][$];
  int  version_value[NUM_CODES][$];
  bit  flip_versions = 1'b0;

  function automatic bit version_allowed(input int code, input int version, input int from,
                                         input int to);
    int current;
    current = -1;
    for (int i = 0; i < version_cycle[code].size(); i++) begin
      if (version_cycle[code][i] <= from) current = version_value[code][i];
      else if (version_cycle[code][i] <= to && version_value[code][i] == version) return 1'b1;
    end
    return current == version;
  endfunction

  always @(negedge clk) begin
    if (rst_n && flip_versions && $urandom_range(99) == 0) begin
      int code;
      code = $urandom_range(1);
      code_version[code] = !code_version[code];
      version_cycle[code].push_back(cycle);
      version_value[code].push_back(int'(code_version[code]));
    end
  end

  function automatic logic [255:0] completion_beat(input completion_t c, input bit phase);
    logic [255:0] beat;
    beat = '0;
    beat[15:0] = 16'(c.tag);
    beat[23:16] = 8'(c.status);
    beat[24] = phase;
    beat[47:40] = 8'(c.passes);
    beat[55:48] = c.iterations;
    beat[57:56] = c.excluded;
    beat[79:64] = 16'(c.sweight_a);
    beat[95:80] = 16'(c.sweight_b);
    beat[111:96] = c.flags;
    beat[127:112] = c.zcount_a;
    beat[143:128] = c.zcount_b;
    return beat;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (!cpl_ready) fail("completion from the sequencer refused");
      if (bind_valid) begin
        bind_queue.push_back(int'(bind_code) * NUM_VERSIONS + int'(bind_version));
        binds[bind_code][bind_version]++;
      end
      if (release_valid) begin
        int key;
        releases_seen++;
        if (release_order.size() == 0) begin
          fail("code version released with no completion sent");
        end else begin
          key = release_order.pop_front();
          if (int'(release_code) * NUM_VERSIONS + int'(release_version) != key)
            fail($sformatf("release of code %0d version %0d, job was bound to %0d", release_code,
                           release_version, key));
          if (binds[release_code][release_version] == 0) fail("release of an unbound version");
          else binds[release_code][release_version]--;
        end
      end
      if (job_valid && job_ready) begin
        jobs_seen++;
        if (expected_jobs.size() == 0) begin
          fail($sformatf("job for tag %0d not expected", job.tag));
        end else begin
          expected_job_s e;
          e = expected_jobs.pop_front();
          if (job.tag !== tag_t'(e.desc.tag) || job.code !== code_id_t'(e.desc.code) ||
              !version_allowed(int'(job.code), int'(job.version), arrival_of[e.desc.serial],
                               cycle) ||
              job.locator_a !== {e.desc.a_channel, e.desc.a_die, e.desc.a_block, e.desc.a_page} ||
              job.locator_b !== {e.desc.b_channel, e.desc.b_die, e.desc.b_block, e.desc.b_page} ||
              job.recipe !== 4'(e.desc.recipe) || job.passes !== 4'(e.desc.passes) ||
              job.budget !== iter_t'(e.budget) || job.dest !== e.desc.dest)
            fail($sformatf("job of descriptor %0d (tag %0d) has wrong fields: %p", e.desc.index,
                           e.desc.tag, job));
          if (bind_queue.size() == 0) begin
            fail("job with no code bind");
          end else begin
            int key;
            key = bind_queue.pop_front();
            if (key != int'(job.code) * NUM_VERSIONS + int'(job.version))
              fail("job bound to another code version than it carries");
          end
          in_flight.push_back('{e.desc.tag, e.desc.hold,
                                cycle + $urandom_range(5, completion_delay_max), int'(job.code),
                                int'(job.version)});
        end
      end
      if (cpl_valid) completions_sent++;
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      job_ready = 1'b0;
      cpl_valid = 1'b0;
    end else begin
      job_ready = $urandom_range(99) < job_ready_percent;
      cpl_valid = 1'b0;
      if (sequencer_on && $urandom_range(99) < 30) begin
        int candidates[$];
        candidates.delete();
        foreach (in_flight[i]) if (!in_flight[i].hold && in_flight[i].due <= cycle)
          candidates.push_back(i);
        if (candidates.size() != 0) begin
          int          pick;
          completion_t c;
          pick = candidates[$urandom_range(candidates.size() - 1)];
          c.tag = tag_t'(in_flight[pick].tag);
          case ($urandom_range(4))
            0: c.status = STATUS_CORRECTED;
            1: c.status = STATUS_CORRECTED_SINGLE;
            2: c.status = STATUS_ERASED;
            3: c.status = STATUS_UNCORRECTABLE;
            default: c.status = STATUS_HOST_ERROR;
          endcase
          c.passes = PASS_W'($urandom_range(1, 8));
          c.iterations = 8'($urandom);
          c.excluded = 2'($urandom);
          c.sweight_a = SW_W'($urandom);
          c.sweight_b = SW_W'($urandom);
          c.zcount_a = ZC_W'($urandom);
          c.zcount_b = ZC_W'($urandom);
          c.flags = FLAGS_W'($urandom_range(0, 16'h3FFF));
          cpl_valid = 1'b1;
          cpl = c;
          expected_completions.push_back('{completion_beat(c, 1'b0), cycle, in_flight[pick].tag});
          release_order.push_back(in_flight[pick].code * NUM_VERSIONS + in_flight[pick].version);
          in_flight.delete(pick);
        end
      end
    end
  end

  function automatic void release_hold(input int tag);
    foreach (in_flight[i]) if (in_flight[i].tag == tag) in_flight[i].hold = 1'b0;
  endfunction

  // a tag is free again once the firmware has read its completion
  bit tag_free[int];
  int free_tags[$];

  // firmware: descriptors in, completions out

  descriptor_s expected_rejects[$];
  int  sq_tail = 0;
  int  sq_size = 1 << SQ_LOG2;
  int  serial_next = 0;
  int  cq_head = 0;
  bit  cq_phase = 1'b1;
  bit  consumer_on = 1'b1;
  int  consumer_pause = 0;
  int  consumed = 0;
  int  rejections_seen = 0;
  int  iter_default_model = 8;
  int  iter_max_model = 32;

  function automatic int expected_cause(input descriptor_s d);
    if (d.tag >= NUM_TAGS) return 1;
    if (!tag_free[d.tag]) return 2;
    if (d.code > 3 || !code_valid[d.code[1:0]]) return 3;
    if (d.passes == 0 || d.passes > 8) return 4;
    if (d.recipe > 15 || !recipe_valid[d.recipe[3:0]]) return 5;
    if (d.a_channel > 15 || d.a_die > 7 || d.b_channel > 15 || d.b_die > 7) return 6;
    if (d.a_channel == d.b_channel) return 7;
    if (d.dest[4:0] != 0) return 8;
    return 0;
  endfunction

  function automatic int budget_of(input int iterations);
    int requested;
    requested = (iterations == 0) ? iter_default_model : iterations;
    return (requested > iter_max_model) ? iter_max_model : requested;
  endfunction

  function automatic descriptor_s good_descriptor(input int tag);
    descriptor_s d;
    int codes[$];
    int recipes[$];
    for (int c = 0; c < NUM_CODES; c++) if (code_valid[c]) codes.push_back(c);
    for (int r = 0; r < RECIPES; r++) if (recipe_valid[r]) recipes.push_back(r);
    d.tag = 16'(tag);
    d.code = 8'(codes[$urandom_range(codes.size() - 1)]);
    d.recipe = 8'(recipes[$urandom_range(recipes.size() - 1)]);
    d.passes = 8'($urandom_range(1, 8));
    d.iterations = ($urandom_range(3) == 0) ? 8'd0 : 8'($urandom_range(1, 80));
    d.a_channel = 8'($urandom_range(0, 15));
    d.b_channel = 8'((d.a_channel + $urandom_range(1, 15)) % 16);
    d.a_die = 8'($urandom_range(0, 7));
    d.b_die = 8'($urandom_range(0, 7));
    d.a_block = 16'($urandom);
    d.a_page = 16'($urandom);
    d.b_block = 16'($urandom);
    d.b_page = 16'($urandom);
    d.dest = {$urandom, $urandom} & ~64'h1F;
    d.hold = 1'b0;
    return d;
  endfunction

  function automatic logic [255:0] descriptor_beat(input descriptor_s d);
    logic [255:0] beat;
    beat = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    beat[15:0] = d.tag;
    beat[23:16] = d.code;
    beat[31:24] = d.recipe;
    beat[39:32] = d.passes;
    beat[47:40] = d.iterations;
    beat[71:64] = d.a_channel;
    beat[79:72] = d.a_die;
    beat[95:80] = d.a_block;
    beat[111:96] = d.a_page;
    beat[135:128] = d.b_channel;
    beat[143:136] = d.b_die;
    beat[159:144] = d.b_block;
    beat[175:160] = d.b_page;
    beat[255:192] = d.dest;
    return beat;
  endfunction

  // Places a descriptor in the ring and records its expected outcome. The caller advances the
  // tail register.
  task automatic place(inout descriptor_s d);
    longint unsigned addr;
    addr = SQ_BASE + 64 * sq_tail;
    d.index = sq_tail;
    d.serial = serial_next++;
    placed_at[sq_tail] = d.serial;
    d.cause = expected_cause(d);
    memory[addr] = descriptor_beat(d);
    memory[addr+32] = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                       $urandom};
    if (d.cause == 0) begin
      int version;
      version = int'(code_version[d.code[1:0]]);
      expected_jobs.push_back('{d, version, budget_of(int'(d.iterations))});
      tag_free[d.tag] = 1'b0;
      foreach (free_tags[i]) if (free_tags[i] == d.tag) begin
        free_tags.delete(i);
        break;
      end
    end else begin
      expected_rejects.push_back(d);
    end
    sq_tail = (sq_tail + 1) % sq_size;
  endtask

  task automatic ring_space(output int space);
    logic [31:0] head;
    read_value(SQ_HEAD, head);
    space = (int'(head) - sq_tail - 1 + sq_size) % sq_size;
  endtask

  task automatic submit(inout descriptor_s d);
    int space;
    int waited;
    waited = 0;
    do begin
      ring_space(space);
      waited++;
      if (waited > WAIT_LIMIT / 10) begin
        fail("submission ring never drained");
        return;
      end
    end while (space == 0);
    place(d);
    write_expect(SQ_TAIL, 32'(sq_tail), OKAY);
  endtask

  // completion consumer, in ring order by phase bit
  int head_written = 0;

  always @(negedge clk) begin
    if (rst_n && consumer_on) begin
      longint unsigned addr;
      addr = cq_base + 32 * cq_head;
      if (consumer_pause > 0) begin
        consumer_pause--;
      end else if (memory.exists(addr) && memory[addr][24] == cq_phase) begin
        consume(memory[addr], cq_phase);
        occupied[cq_head] = 1'b0;
        cq_head = (cq_head + 1) % cq_size;
        if (cq_head == 0) cq_phase = !cq_phase;
        consumer_pause = ($urandom_range(9) == 0) ? $urandom_range(50, 400) :
            $urandom_range(0, 20);
      end
    end
  end

  // the head register follows the consumer, one write at a time
  always begin
    @(negedge clk);
    if (rst_n && consumer_on && head_written != cq_head) begin
      int value;
      value = cq_head;
      write_expect(CQ_HEAD, 32'(value), OKAY);
      head_written = value;
    end
  end

  task automatic consume(input logic [255:0] beat, input bit phase);
    consumed++;
    if (beat[23:16] == 8'(STATUS_REJECTED)) begin
      descriptor_s d;
      logic [255:0] expected;
      rejections_seen++;
      if (expected_rejects.size() == 0) begin
        fail($sformatf("unexpected rejection of tag %0d cause %0d", beat[15:0], beat[39:32]));
        return;
      end
      d = expected_rejects.pop_front();
      expected = '0;
      expected[15:0] = d.tag;
      expected[23:16] = 8'(STATUS_REJECTED);
      expected[24] = phase;
      expected[39:32] = 8'(d.cause);
      if (beat !== expected)
        fail($sformatf("rejection of descriptor %0d: %h, expected %h", d.index, beat[63:0],
                       expected[63:0]));
      // completions sent before the descriptor arrived finished first
      foreach (expected_completions[i]) begin
        if (arrival_of.exists(d.serial) && expected_completions[i].sent < arrival_of[d.serial] &&
            !relocated_tag.exists(expected_completions[i].tag))
          fail($sformatf("rejection of descriptor %0d passed an earlier completion", d.index));
      end
    end else begin
      expected_entry_s e;
      logic [255:0] expected;
      int position;
      position = -1;
      foreach (expected_completions[i]) begin
        if (expected_completions[i].tag == int'(beat[15:0])) begin
          position = i;
          break;
        end
      end
      if (position < 0) begin
        fail($sformatf("unexpected completion of tag %0d", beat[15:0]));
        return;
      end

      // only an entry moved to a new ring falls behind the ones finished after it
      for (int i = 0; i < position; i++) begin
        if (!relocated_tag.exists(expected_completions[i].tag)) begin
          fail($sformatf("completion of tag %0d read before the one of tag %0d", beat[15:0],
                         expected_completions[i].tag));
          break;
        end
      end
      e = expected_completions[position];
      expected_completions.delete(position);
      if (relocated_tag.exists(e.tag)) relocated_tag.delete(e.tag);
      expected = e.beat;
      expected[24] = phase;
      if (beat !== expected)
        fail($sformatf("completion of tag %0d: %h, expected %h", e.tag, beat[143:0],
                       expected[143:0]));
      tag_free[e.tag] = 1'b1;
      free_tags.push_back(e.tag);
    end
  endtask

  task automatic wait_until_drained(input string name);
    int waited;
    waited = 0;
    while ((expected_jobs.size() != 0 || in_flight.size() != 0 || expected_rejects.size() != 0 ||
            expected_completions.size() != 0) && waited < WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= WAIT_LIMIT)
      fail($sformatf("%s: not drained (%0d jobs, %0d in flight, %0d rejects, %0d completions)",
                     name, expected_jobs.size(), in_flight.size(), expected_rejects.size(),
                     expected_completions.size()));
    repeat (20) @(negedge clk);
    check_idle(name);
  endtask

  // with every completion read, no tag is busy and no code version bound
  task automatic check_idle(input string name);
    logic [31:0] value;
    while (head_written != cq_head) @(negedge clk);
    read_value(STATUS, value);
    if (value[2] !== 1'b1) fail($sformatf("%s: STATUS %h, not idle", name, value));
    for (int c = 0; c < NUM_CODES; c++)
      for (int v = 0; v < NUM_VERSIONS; v++)
        if (binds[c][v] != 0) fail($sformatf("%s: code %0d version %0d still bound", name, c, v));
  endtask

  // tests

  task automatic reset_models();
    expected_jobs.delete();
    in_flight.delete();
    expected_completions.delete();
    expected_rejects.delete();
    bind_queue.delete();
    release_order.delete();
    read_fail_once.delete();
    read_allow = -1;
    read_hold = 1'b0;
    placed_at.delete();
    arrival_of.delete();
    occupied.delete();
    write_fail_next = 1'b0;
    write_response_hold = 1'b0;
    failed_writes.delete();
    retry_open = 1'b0;
    relocated_tag.delete();
    cq_base = CQ_BASE;
    cq_size = 1 << CQ_LOG2;
    cq_next_index = 0;
    cq_write_phase = 1'b1;
    head_written = 0;
    sq_tail = 0;
    cq_head = 0;
    cq_phase = 1'b1;
    consumer_pause = 0;
    iter_default_model = 8;
    iter_max_model = 32;
    for (int c = 0; c < NUM_CODES; c++)
      for (int v = 0; v < NUM_VERSIONS; v++) binds[c][v] = 0;
    free_tags.delete();
    tag_free.delete();
    for (int t = 0; t < NUM_TAGS; t++) begin
      tag_free[t] = 1'b1;
      free_tags.push_back(t);
    end
    for (int i = 0; i < cq_size; i++) memory[cq_base+32*i] = '0;
  endtask

  task automatic check_reset_values();
    logic [31:0] build;
    build = {3'b0, 5'(NUM_SLOTS), 4'b0, 4'(NUM_PORTS), 8'(NUM_TAGS), 4'b0, 4'(NUM_CORES)};
    read_expect(ID, 32'h4B53_0100);
    read_expect(BUILD, build);
    read_expect(CTRL, 0);
    read_expect(STATUS, 32'h4);
    read_expect(IRQ_STATUS, 0);
    read_expect(IRQ_ENABLE, 0);
    read_expect(FETCH_ERR_INDEX, 0);
    read_expect(HALT_CLEAR, 0);
    read_expect(SQ_BASE_LO, 0);
    read_expect(SQ_BASE_HI, 0);
    read_expect(SQ_SIZE, 6);
    read_expect(SQ_TAIL, 0);
    read_expect(SQ_HEAD, 0);
    read_expect(CQ_BASE_LO, 0);
    read_expect(CQ_BASE_HI, 0);
    read_expect(CQ_SIZE, 6);
    read_expect(CQ_HEAD, 0);
    read_expect(CQ_TAIL, 0);
    read_expect(CQ_PHASE, 1);
    read_expect(ITER_DEFAULT, 8);
    read_expect(ITER_MAX, 32);
    read_expect(TIMEOUT, 600000);
    read_expect(ERASED_THRESHOLD, 368);
    read_expect(GARBAGE_THRESHOLD, 1900);
    read_expect(WEIGHT_THRESHOLD1, 160);
    read_expect(WEIGHT_THRESHOLD2, 256);
    read_expect(WEIGHT_THRESHOLD3, 320);
    read_expect(JOBS_ACCEPTED, 0);
    read_expect(JOBS_REJECTED, 0);
    read_expect(JOBS_COMPLETED, 0);
    if (config_regs !== config_t'{32'd600000, 16'd368, 13'd1900, 13'd160, 13'd256, 13'd320})
      fail("settings output differs from the reset values");
  endtask

  task automatic check_register_access();
    // read-write fields and their masks
    write_expect(SQ_BASE_LO, 32'hFFFF_FFFF, OKAY);
    read_expect(SQ_BASE_LO, 32'hFFFF_FFC0);
    write_expect(CQ_BASE_LO, 32'hFFFF_FFFF, OKAY);
    read_expect(CQ_BASE_LO, 32'hFFFF_FFE0);
    write_expect(SQ_BASE_HI, 32'h8765_4321, OKAY);
    read_expect(SQ_BASE_HI, 32'h8765_4321);
    write_expect(CQ_BASE_HI, 32'h1234_5678, OKAY);
    read_expect(CQ_BASE_HI, 32'h1234_5678);
    write_expect(SQ_SIZE, 32'hFFFF_FFF5, OKAY);
    read_expect(SQ_SIZE, 5);
    write_expect(CQ_SIZE, 32'h0000_0031, OKAY);
    read_expect(CQ_SIZE, 1);
    write_expect(SQ_TAIL, 32'hFFFF_FFFF, OKAY);
    read_expect(SQ_TAIL, 32'hFFF);
    write_expect(SQ_TAIL, 0, OKAY);
    write_expect(CQ_HEAD, 32'h0000_1ABC, OKAY);
    read_expect(CQ_HEAD, 32'hABC);
    write_expect(CQ_HEAD, 0, OKAY);
    write_expect(IRQ_ENABLE, 32'hFFFF_FFFF, OKAY);
    read_expect(IRQ_ENABLE, 32'h1F);
    write_expect(IRQ_ENABLE, 0, OKAY);
    write_expect(ITER_DEFAULT, 32'h0000_0145, OKAY);
    read_expect(ITER_DEFAULT, 5);
    write_expect(ITER_DEFAULT, 0, OKAY);
    read_expect(ITER_DEFAULT, 1);
    write_expect(ITER_MAX, 32'h40, OKAY);
    read_expect(ITER_MAX, 1);
    write_expect(ITER_MAX, 63, OKAY);
    read_expect(ITER_MAX, 63);
    write_expect(TIMEOUT, 63, OKAY);
    read_expect(TIMEOUT, 64);
    write_expect(TIMEOUT, 32'hDEAD_BEEF, OKAY);
    read_expect(TIMEOUT, 32'hDEAD_BEEF);
    write_expect(ERASED_THRESHOLD, 32'hABCD_1234, OKAY);
    read_expect(ERASED_THRESHOLD, 32'h1234);
    write_expect(GARBAGE_THRESHOLD, 32'hFFFF_FFFF, OKAY);
    read_expect(GARBAGE_THRESHOLD, 32'h1FFF);
    write_expect(WEIGHT_THRESHOLD1, 32'h0000_2001, OKAY);
    read_expect(WEIGHT_THRESHOLD1, 1);
    write_expect(WEIGHT_THRESHOLD2, 32'h0000_0ABC, OKAY);
    read_expect(WEIGHT_THRESHOLD2, 32'hABC);
    write_expect(WEIGHT_THRESHOLD3, 32'h0000_1001, OKAY);
    read_expect(WEIGHT_THRESHOLD3, 32'h1001);
    @(negedge clk);
    if (config_regs !== config_t'{32'hDEAD_BEEF, 16'h1234, 13'h1FFF, 13'd1, 13'hABC, 13'h1001})
      fail("settings output does not follow the registers");

    // read-only registers ignore writes
    write_expect(ID, 0, OKAY);
    read_expect(ID, 32'h4B53_0100);
    write_expect(STATUS, 0, OKAY);
    read_expect(STATUS, 32'h4);
    write_expect(SQ_HEAD, 5, OKAY);
    read_expect(SQ_HEAD, 0);
    write_expect(CQ_TAIL, 5, OKAY);
    read_expect(CQ_TAIL, 0);
    write_expect(CQ_PHASE, 0, OKAY);
    read_expect(CQ_PHASE, 1);
    write_expect(JOBS_ACCEPTED, 7, OKAY);
    read_expect(JOBS_ACCEPTED, 0);
    write_expect(FETCH_ERR_INDEX, 7, OKAY);
    read_expect(FETCH_ERR_INDEX, 0);

    // undefined addresses
    write_expect(16'h0034, 1, SLVERR);
    read_expect(16'h0034, 0, SLVERR);
    read_expect(16'h009C, 0, SLVERR);
    read_expect(16'h0FFC, 0, SLVERR);
    write_expect(16'h0058, 1, SLVERR);

    // ring registers while their ring is enabled
    write_expect(CTRL, 32'h3, OKAY);
    read_expect(CTRL, 32'h3);
    write_expect(SQ_BASE_LO, 0, SLVERR);
    write_expect(SQ_BASE_HI, 0, SLVERR);
    write_expect(SQ_SIZE, 3, SLVERR);
    write_expect(CQ_BASE_LO, 0, SLVERR);
    write_expect(CQ_BASE_HI, 0, SLVERR);
    write_expect(CQ_SIZE, 3, SLVERR);
    read_expect(SQ_BASE_HI, 32'h8765_4321);
    read_expect(SQ_SIZE, 5);
    read_expect(CQ_SIZE, 1);
    write_expect(CTRL, 32'hFFFF_FFFC, OKAY);
    read_expect(CTRL, 0);

    // settings back to their defaults
    write_expect(ITER_DEFAULT, 8, OKAY);
    write_expect(ITER_MAX, 32, OKAY);

    // other regions go out on the register bus
    for (int i = 0; i < 32; i++) begin
      logic [15:0] addr;
      logic [31:0] data;
      logic        error;
      addr = {4'(i % 15 + 1), 10'($urandom), 2'b00};
      if (i == 30) addr = 16'h1FFC;
      error = addr[15:12] > 4'h5 || addr == 16'h1FFC;
      bus_seen.delete();
      if (i % 2 == 0) begin
        data = $urandom;
        write_expect(addr, data, error ? SLVERR : OKAY);
        if (bus_seen.size() != 1 || bus_seen[0].write !== 1'b1 || bus_seen[0].addr !== addr ||
            bus_seen[0].wdata !== data)
          fail($sformatf("write to %h not forwarded once as sent", addr));
      end else begin
        read_expect(addr, error ? 32'h0 : bus_read_data(addr), error ? SLVERR : OKAY);
        if (bus_seen.size() != 1 || bus_seen[0].write !== 1'b0 || bus_seen[0].addr !== addr)
          fail($sformatf("read of %h not forwarded once", addr));
      end
    end
    bus_seen.delete();
    read_expect(ITER_MAX, 32);
    if (bus_seen.size() != 0) fail("front end register access appeared on the register bus");
  endtask

  // region 0x0 ignores address bits 1:0 like every other region
  task automatic unaligned_access();
    logic [31:0] timeout_value;
    write_expect(IRQ_ENABLE + 16'd1, 32'h9, OKAY);
    read_expect(IRQ_ENABLE + 16'd1, 32'h9);
    read_expect(IRQ_ENABLE, 32'h9);
    read_expect(IRQ_ENABLE + 16'd3, 32'h9);
    write_expect(IRQ_ENABLE + 16'd2, 0, OKAY);
    read_expect(IRQ_ENABLE, 0);
    read_value(TIMEOUT, timeout_value);
    write_expect(TIMEOUT + 16'd1, 32'h0001_2345, OKAY);
    read_expect(TIMEOUT + 16'd3, 32'h0001_2345);
    read_expect(TIMEOUT, 32'h0001_2345);
    write_expect(TIMEOUT + 16'd2, timeout_value, OKAY);
    read_expect(TIMEOUT + 16'd1, timeout_value);
    read_expect(ID + 16'd2, 32'h4B53_0100);
    read_expect(STATUS + 16'd3, 32'h4);
    write_expect(16'h0035, 1, SLVERR);
    read_expect(16'h0037, 0, SLVERR);
  endtask

  // A read that waits for its unit leaves the slave's write channels ready, so a write's address
  // and data are taken before the read is answered. The write then follows the read.
  task automatic read_waits_for_write();
    logic [15:0] read_addr;
    bit          aw_taken;
    bit          w_taken;
    read_addr = 16'h1010;
    csr_acquire();
    bus_delay_fixed = 5;
    @(negedge clk);
    csr_arvalid = 1'b1;
    csr_araddr = read_addr;
    @(posedge clk);
    if (!csr_arready) fail("read address not taken while idle");
    @(negedge clk);
    csr_arvalid = 1'b0;
    csr_awvalid = 1'b1;
    csr_awaddr = IRQ_ENABLE;
    @(posedge clk);
    aw_taken = csr_awready;
    @(negedge clk);
    csr_awvalid = !aw_taken;
    csr_wvalid = 1'b1;
    csr_wdata = 32'h0000_0015;
    @(posedge clk);
    w_taken = csr_wready;
    @(negedge clk);
    csr_awvalid = 1'b0;
    csr_wvalid = 1'b0;
    if (!aw_taken || !w_taken) fail("write not taken while a read waits for its unit");
    if (!bus_req.valid || bus_req.write || bus_req.addr !== read_addr)
      fail("read of region 1 not waiting on the register bus");
    csr_rready = 1'b1;
    csr_bready = 1'b1;
    while (!csr_rvalid) @(negedge clk);
    if (csr_rdata !== bus_read_data(read_addr) || csr_rresp !== OKAY)
      fail("read answered wrong while a write waited");
    @(negedge clk);
    csr_rready = 1'b0;
    while (!csr_bvalid) @(negedge clk);
    if (csr_bresp !== OKAY) fail("write behind a waiting read not answered OKAY");
    @(negedge clk);
    csr_bready = 1'b0;
    bus_delay_fixed = 0;
    csr_release();
    read_expect(IRQ_ENABLE, 32'h15);
    write_expect(IRQ_ENABLE, 0, OKAY);
  endtask

  task automatic configure_rings();
    write_expect(SQ_BASE_LO, SQ_BASE[31:0], OKAY);
    write_expect(SQ_BASE_HI, SQ_BASE[63:32], OKAY);
    write_expect(SQ_SIZE, SQ_LOG2, OKAY);
    write_expect(CQ_BASE_LO, CQ_BASE[31:0], OKAY);
    write_expect(CQ_BASE_HI, CQ_BASE[63:32], OKAY);
    write_expect(CQ_SIZE, CQ_LOG2, OKAY);
    read_expect(SQ_HEAD, 0);
    read_expect(CQ_TAIL, 0);
    read_expect(CQ_PHASE, 1);
    write_expect(CTRL, 32'h3, OKAY);
  endtask

  task automatic set_version(input int code, input bit valid, input int version);
    code_valid[code] = valid;
    code_version[code] = version_t'(version);
    version_cycle[code].push_back(cycle);
    version_value[code].push_back(version);
  endtask

  task automatic commit_codes();
    @(negedge clk);
    for (int c = 0; c < NUM_CODES; c++) begin
      version_cycle[c].delete();
      version_value[c].delete();
    end
    set_version(0, 1'b1, 0);
    set_version(1, 1'b1, 1);
    set_version(2, 1'b0, 0);
    set_version(3, 1'b1, 0);
    recipe_valid = 16'b1000_0000_0010_0101;
  endtask

  // one descriptor for every cause, each followed by a good one
  task automatic every_cause();
    descriptor_s d;
    int          held_tag;
    int          causes_seen[int];

    // hold a job so its tag stays busy
    d = good_descriptor(free_tags[0]);
    d.hold = 1'b1;
    held_tag = d.tag;
    submit(d);

    for (int cause = 1; cause <= 8; cause++) begin
      for (int variant = 0; variant < 2; variant++) begin
        d = good_descriptor(free_tags[$urandom_range(free_tags.size() - 1)]);
        case (cause)
          1: d.tag = (variant == 0) ? 16'(NUM_TAGS) : 16'hFFFF;
          2: d.tag = 16'(held_tag);
          3: d.code = (variant == 0) ? 8'd2 : 8'd4;
          4: d.passes = (variant == 0) ? 8'd0 : 8'd9;
          5: d.recipe = (variant == 0) ? 8'd1 : 8'd16;
          6: begin
            if (variant == 0) d.b_die = 8'd8;
            else d.a_channel = 8'd16;
          end
          7: d.b_channel = d.a_channel;
          default: d.dest[4:0] = (variant == 0) ? 5'h10 : 5'h01;
        endcase
        // a later check failing as well must not hide the first cause
        if (variant == 1 && cause < 8) d.dest[0] = 1'b1;
        if (expected_cause(d) != cause) fail($sformatf("cause %0d not built", cause));
        causes_seen[expected_cause(d)] = 1;
        submit(d);
        d = good_descriptor(free_tags[$urandom_range(free_tags.size() - 1)]);
        submit(d);
      end
    end

    // a tag equal to NUM_TAGS - 1 is in range
    d = good_descriptor(NUM_TAGS - 1);
    if (tag_free[NUM_TAGS-1]) submit(d);

    // budgets: default, clamp and pass-through
    for (int i = 0; i < 3; i++) begin
      d = good_descriptor(free_tags[$urandom_range(free_tags.size() - 1)]);
      d.iterations = (i == 0) ? 8'd0 : (i == 1) ? 8'd255 : 8'd32;
      submit(d);
    end

    while (expected_rejects.size() != 0 || expected_jobs.size() != 0) @(negedge clk);
    release_hold(held_tag);
    wait_until_drained("causes");
    if (causes_seen.size() != 8) fail("not every cause was produced");
  endtask

  // ITER_DEFAULT above ITER_MAX, then a field below ITER_MAX
  task automatic budget_rule();
    descriptor_s d;
    int          fields[2] = '{0, 40};
    int          maximums[2] = '{20, 63};
    int          budgets[2] = '{20, 40};

    write_expect(ITER_DEFAULT, 40, OKAY);
    iter_default_model = 40;
    for (int i = 0; i < 2; i++) begin
      write_expect(ITER_MAX, 32'(maximums[i]), OKAY);
      iter_max_model = maximums[i];
      if (budget_of(fields[i]) != budgets[i]) fail("budget model does not follow the rule");
      d = good_descriptor(free_tags[$urandom_range(free_tags.size() - 1)]);
      d.iterations = 8'(fields[i]);
      submit(d);
      while (expected_jobs.size() != 0) @(negedge clk);
    end

    write_expect(ITER_DEFAULT, 8, OKAY);
    write_expect(ITER_MAX, 32, OKAY);
    iter_default_model = 8;
    iter_max_model = 32;
    wait_until_drained("budget rule");
  endtask

  task automatic random_traffic(input int count, input string name);
    for (int i = 0; i < count; i++) begin
      descriptor_s d;
      while (free_tags.size() == 0) @(negedge clk);
      d = good_descriptor(free_tags[$urandom_range(free_tags.size() - 1)]);
      if ($urandom_range(9) == 0) begin
        case ($urandom_range(3))
          0: d.passes = 8'd0;
          1: d.b_channel = d.a_channel;
          2: d.tag = 16'(NUM_TAGS + $urandom_range(0, 100));
          default: d.dest[3] = 1'b1;
        endcase
      end
      submit(d);
    end
    wait_until_drained(name);
  endtask

  task automatic fetch_error();
    descriptor_s d;
    logic [31:0] value;
    int          failed_index;
    int          reads_before;

    // Error on the third of several descriptors fetched back to back. The reads behind it are
    // held until the fetch has been resumed, so their data arrives after HALT_CLEAR.
    failed_index = (sq_tail + 2) % sq_size;
    read_fail_once.push_back(SQ_BASE + 64 * failed_index);
    read_allow = 3;
    reads_before = reads_issued;
    for (int i = 0; i < 5; i++) begin
      d = good_descriptor(free_tags[$urandom_range(free_tags.size() - 1)]);
      place(d);
    end
    write_expect(SQ_TAIL, 32'(sq_tail), OKAY);
    repeat (300) @(negedge clk);
    if (reads_issued - reads_before != 5) fail("fetch error: reads behind the error not issued");
    read_value(STATUS, value);
    if (value[0] !== 1'b1) fail("fetch not halted after a read error");
    read_expect(FETCH_ERR_INDEX, 32'(failed_index));
    read_expect(SQ_HEAD, 32'(failed_index));
    read_value(IRQ_STATUS, value);
    if (value[IRQ_FETCH_ERROR] !== 1'b1) fail("FETCH_ERROR not raised");
    if (expected_jobs.size() != 3) fail($sformatf("%0d jobs left after the halt, expected 3",
                                                   expected_jobs.size()));
    reads_before = reads_issued;
    repeat (200) @(negedge clk);
    if (reads_issued != reads_before) fail("descriptors read while the fetch is halted");
    write_expect(HALT_CLEAR, 1, OKAY);
    repeat (20) @(negedge clk);
    read_allow = -1;

    write_expect(IRQ_STATUS, 32'(1 << IRQ_FETCH_ERROR), OKAY);
    wait_until_drained("fetch error");
    read_value(STATUS, value);
    if (value[0] !== 1'b0) fail("fetch still halted after HALT_CLEAR");
    read_value(IRQ_STATUS, value);
    if (value[IRQ_FETCH_ERROR] !== 1'b0) fail("FETCH_ERROR not cleared");
  endtask

  task automatic completion_error();
    descriptor_s d;
    logic [31:0] value;
    int          writes_before;

    d = good_descriptor(free_tags[$urandom_range(free_tags.size() - 1)]);
    write_fail_next = 1'b1;
    submit(d);
    repeat (400) @(negedge clk);
    read_value(STATUS, value);
    if (value[1] !== 1'b1) fail("posting not halted after a write error");
    read_value(IRQ_STATUS, value);
    if (value[IRQ_COMPLETION_ERROR] !== 1'b1) fail("COMPLETION_ERROR not raised");
    if (failed_writes.size() == 0) fail("write error not seen");

    // more completions wait behind the halt
    for (int i = 0; i < 2; i++) begin
      d = good_descriptor(free_tags[$urandom_range(free_tags.size() - 1)]);
      submit(d);
    end
    repeat (400) @(negedge clk);
    writes_before = writes_issued;
    repeat (100) @(negedge clk);
    if (writes_issued != writes_before) fail("completions written while posting is halted");

    write_expect(IRQ_STATUS, 32'(1 << IRQ_COMPLETION_ERROR), OKAY);
    retry_open = 1'b1;
    write_expect(HALT_CLEAR, 2, OKAY);
    wait_until_drained("completion error");
    if (failed_writes.size() != 0) fail("failed completion not written again");
    read_value(STATUS, value);
    if (value[1] !== 1'b0) fail("posting still halted after HALT_CLEAR");
  endtask

  // Descriptor reads answered EXOKAY on the first beat, the second beat and both.
  task automatic fetch_exokay();
    logic [31:0] accepted_before;
    logic [31:0] value;

    read_value(JOBS_ACCEPTED, accepted_before);
    for (int beats = 1; beats <= 3; beats++) begin
      descriptor_s d;
      int          waited;
      read_exokay_beats = 2'(beats);
      d = good_descriptor(free_tags[$urandom_range(free_tags.size() - 1)]);
      submit(d);
      waited = 0;
      while (expected_jobs.size() != 0 && waited < 2000) begin
        @(negedge clk);
        waited++;
      end
      read_exokay_beats = 2'b00;
      read_value(STATUS, value);
      if (value[0] !== 1'b0) begin
        fail($sformatf("fetch halted by a read answered EXOKAY on beats %b", 2'(beats)));
        write_expect(HALT_CLEAR, 1, OKAY);
      end
      read_value(IRQ_STATUS, value);
      if (value[IRQ_FETCH_ERROR] !== 1'b0) begin
        fail($sformatf("FETCH_ERROR raised by a read answered EXOKAY on beats %b", 2'(beats)));
        write_expect(IRQ_STATUS, 32'(1 << IRQ_FETCH_ERROR), OKAY);
      end
    end
    wait_until_drained("fetch EXOKAY");
    read_value(JOBS_ACCEPTED, value);
    if (value - accepted_before != 3)
      fail($sformatf("%0d jobs accepted from reads answered EXOKAY, expected 3",
                     value - accepted_before));
  endtask

  // Completion writes answered EXOKAY count as written and leave posting running.
  task automatic completion_exokay();
    logic [31:0] completed_before;
    logic [31:0] value;
    int          waited;

    read_value(JOBS_COMPLETED, completed_before);
    write_exokay = 1'b1;
    for (int i = 0; i < 3; i++) begin
      descriptor_s d;
      d = good_descriptor(free_tags[$urandom_range(free_tags.size() - 1)]);
      submit(d);
    end
    waited = 0;
    while ((expected_jobs.size() != 0 || in_flight.size() != 0 ||
            expected_completions.size() != 0) && waited < 3000) begin
      @(negedge clk);
      waited++;
    end
    write_exokay = 1'b0;
    read_value(STATUS, value);
    if (value[1] !== 1'b0) begin
      fail("posting halted by a completion write answered EXOKAY");
      write_expect(HALT_CLEAR, 2, OKAY);
    end
    read_value(IRQ_STATUS, value);
    if (value[IRQ_COMPLETION_ERROR] !== 1'b0) begin
      fail("COMPLETION_ERROR raised by a completion write answered EXOKAY");
      write_expect(IRQ_STATUS, 32'(1 << IRQ_COMPLETION_ERROR), OKAY);
    end
    wait_until_drained("completion EXOKAY");
    read_value(JOBS_COMPLETED, value);
    if (value - completed_before != 3)
      fail($sformatf("JOBS_COMPLETED rose by %0d for 3 writes answered EXOKAY",
                     value - completed_before));
  endtask

  // The caller has disabled the completion ring and stopped the consumer.
  task automatic move_completion_ring(input logic [63:0] base, input int log2);
    write_expect(CQ_BASE_LO, base[31:0], OKAY);
    write_expect(CQ_BASE_HI, base[63:32], OKAY);
    write_expect(CQ_SIZE, 32'(log2), OKAY);
    write_expect(CQ_HEAD, 0, OKAY);
    cq_base = base;
    cq_size = 1 << log2;
    cq_ring++;
    cq_next_index = 0;
    cq_write_phase = 1'b1;
    cq_head = 0;
    cq_phase = 1'b1;
    head_written = 0;
    occupied.delete();
    foreach (failed_writes[i]) begin
      failed_writes[i].moved = 1'b1;
      relocated_tag[int'(failed_writes[i].data[15:0])] = 1'b1;
    end
    for (int i = 0; i < cq_size; i++) memory[cq_base+32*i] = '0;
    read_expect(CQ_TAIL, 0);
    read_expect(CQ_PHASE, 1);
  endtask

  // firmware reads the entries written behind a failed one, found by their phase
  task automatic consume_written();
    int index;
    bit phase;
    index = cq_head;
    phase = cq_phase;
    for (int k = 0; k < cq_size - 1; k++) begin
      if (occupied.exists(index) && occupied[index]) begin
        consume(memory[cq_base+32*index], phase);
        occupied[index] = 1'b0;
      end
      index = (index + 1) % cq_size;
      if (index == 0) phase = !phase;
    end
  endtask

  task automatic wait_writes_answered(input string name);
    int waited;
    waited = 0;
    while ((write_responses.size() != 0 || write_addresses.size() != 0 ||
            write_beats.size() != 0 || wr_addr_valid || wr_data_valid) && waited < WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= WAIT_LIMIT) fail($sformatf("%s: completion writes not answered", name));
  endtask

  // Moves the ring while the failed entries wait, then resumes posting on the new ring.
  task automatic resume_on_new_ring(input string name, input logic [63:0] base, input int log2);
    logic [31:0] value;
    int          failed;
    int          relocated_before;
    failed = failed_writes.size();
    relocated_before = relocated_writes;
    read_value(STATUS, value);
    if (value[1] !== 1'b1) fail($sformatf("%s: posting not halted after a write error", name));
    foreach (failed_writes[i]) relocated_tag[int'(failed_writes[i].data[15:0])] = 1'b1;
    consume_written();
    write_expect(CTRL, 32'h1, OKAY);
    move_completion_ring(base, log2);
    write_expect(IRQ_STATUS, 32'(1 << IRQ_COMPLETION_ERROR), OKAY);
    retry_open = 1'b1;
    write_expect(HALT_CLEAR, 2, OKAY);
    write_expect(CTRL, 32'h3, OKAY);
    consumer_on = 1'b1;
    wait_until_drained(name);
    if (failed_writes.size() != 0)
      fail($sformatf("%s: %0d failed entries not written again", name, failed_writes.size()));
    if (relocated_writes - relocated_before != failed)
      fail($sformatf("%s: %0d of %0d failed entries written on the new ring", name,
                     relocated_writes - relocated_before, failed));
    $display("%s: %s, failed entries written on the new ring: %0d", NAME, name, failed);
    read_value(STATUS, value);
    if (value[1] !== 1'b0) fail($sformatf("%s: posting still halted", name));
  endtask

  // The first completion write of an 8-entry ring fails. Firmware waits for every response,
  // reads what was written, and moves the ring to a new base before HALT_CLEAR.
  task automatic ring_move();
    int waited;

    consumer_on = 1'b0;
    write_expect(CTRL, 32'h1, OKAY);
    move_completion_ring(CQ_BASE, 3);
    write_expect(CTRL, 32'h3, OKAY);
    consumer_on = 1'b1;

    write_fail_next = 1'b1;
    for (int i = 0; i < 6; i++) begin
      descriptor_s d;
      d = good_descriptor(free_tags[$urandom_range(free_tags.size() - 1)]);
      submit(d);
    end
    waited = 0;
    while (failed_writes.size() == 0 && waited < WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    consumer_on = 1'b0;
    repeat (300) @(negedge clk);
    wait_writes_answered("ring move");
    resume_on_new_ring("ring move", 64'h0000_0077_FFFF_FF80, 3);
  endtask

  // Two failed entries at index 4 or above of an 8-entry ring are moved to a ring of 4 entries.
  task automatic ring_move_past_size();
    int waited;

    while (cq_next_index < 4 || cq_next_index > 6) begin
      descriptor_s d;
      d = good_descriptor(free_tags[$urandom_range(free_tags.size() - 1)]);
      submit(d);
      wait_until_drained("ring move past the size, lead-in");
    end

    write_response_hold = 1'b1;
    for (int i = 0; i < 4; i++) begin
      descriptor_s d;
      d = good_descriptor(free_tags[$urandom_range(free_tags.size() - 1)]);
      submit(d);
    end
    waited = 0;
    while (write_responses.size() < 4 && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    if (write_responses.size() < 2) begin
      fail("ring move past the size: fewer than two completion writes issued");
    end else begin
      write_responses[0].fail = 1'b1;
      write_responses[1].fail = 1'b1;
    end
    consumer_on = 1'b0;
    write_response_hold = 1'b0;
    wait_writes_answered("ring move past the size");
    foreach (failed_writes[i])
      if ((failed_writes[i].addr - cq_base) / 32 < 4)
        fail("ring move past the size: a failed entry lies below index 4");
    resume_on_new_ring("ring move past the size", 64'h0000_0123_4567_8900, 2);

    consumer_on = 1'b0;
    write_expect(CTRL, 32'h1, OKAY);
    move_completion_ring(CQ_BASE, CQ_LOG2);
    write_expect(CTRL, 32'h3, OKAY);
    consumer_on = 1'b1;
  endtask

  // Reads still out when the ring is set up again are dropped, and the new ring starts at 0.
  task automatic ring_reset();
    descriptor_s d;
    int          reads_before;
    int          arrivals_before;
    int          waited;

    read_hold = 1'b1;
    reads_before = reads_issued;
    arrivals_before = arrivals;
    for (int i = 0; i < 3; i++) begin
      d = good_descriptor(free_tags[$urandom_range(free_tags.size() - 1)]);
      if (i == 1) d.passes = 8'd0;
      place(d);
    end
    write_expect(SQ_TAIL, 32'(sq_tail), OKAY);
    waited = 0;
    while (reads_issued - reads_before < 3 && waited < 1000) begin
      @(negedge clk);
      waited++;
    end
    if (reads_issued - reads_before != 3) fail("ring reset: reads not issued");
    write_expect(CTRL, 32'h2, OKAY);
    write_expect(SQ_BASE_LO, SQ_BASE[31:0], OKAY);
    read_expect(SQ_HEAD, 0);
    write_expect(SQ_TAIL, 0, OKAY);
    read_hold = 1'b0;
    while (arrivals - arrivals_before < 3) @(negedge clk);
    repeat (50) @(negedge clk);

    // none of the three may leave
    if (expected_jobs.size() != 2 || expected_rejects.size() != 1)
      fail("ring reset: a dropped descriptor was checked");
    for (int i = 0; i < 2; i++) begin
      tag_free[expected_jobs[$].desc.tag] = 1'b1;
      free_tags.push_back(expected_jobs[$].desc.tag);
      void'(expected_jobs.pop_back());
    end
    void'(expected_rejects.pop_back());
    sq_tail = 0;
    write_expect(CTRL, 32'h3, OKAY);
    for (int i = 0; i < 4; i++) begin
      d = good_descriptor(free_tags[$urandom_range(free_tags.size() - 1)]);
      submit(d);
    end
    wait_until_drained("ring reset");
  endtask

  task automatic interrupts();
    descriptor_s d;
    logic [31:0] value;
    int          waited;

    write_expect(IRQ_STATUS, 32'h1F, OKAY);
    read_expect(IRQ_STATUS, 0);
    write_expect(IRQ_ENABLE, 32'(1 << IRQ_COMPLETION), OKAY);
    if (irq) fail("interrupt high with no status");
    d = good_descriptor(free_tags[0]);
    submit(d);
    waited = 0;
    while (!irq && waited < WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (!irq) fail("no interrupt for a completion");
    wait_until_drained("interrupt");
    read_value(IRQ_STATUS, value);
    if (value[IRQ_COMPLETION] !== 1'b1) fail("COMPLETION status not set");
    write_expect(IRQ_ENABLE, 0, OKAY);
    @(negedge clk);
    if (irq) fail("interrupt high while disabled");
    write_expect(IRQ_ENABLE, 32'(1 << IRQ_COMPLETION), OKAY);
    @(negedge clk);
    if (!irq) fail("interrupt low while its status and enable are set");
    write_expect(IRQ_STATUS, 32'(1 << IRQ_COMPLETION), OKAY);
    @(negedge clk);
    if (irq) fail("interrupt high after write-one-to-clear");
    read_expect(IRQ_STATUS, 0);

    // events of the other units
    write_expect(IRQ_ENABLE, 32'h1F, OKAY);
    @(negedge clk);
    event_irq = 4'b0001;
    @(negedge clk);
    event_irq = 4'b0010;
    @(negedge clk);
    event_irq = 4'b1100;
    @(negedge clk);
    event_irq = 4'b0000;
    read_expect(IRQ_STATUS, 32'h18);
    if (!irq) fail("interrupt low for unit events");
    write_expect(IRQ_STATUS, 32'h08, OKAY);
    read_expect(IRQ_STATUS, 32'h10);
    write_expect(IRQ_STATUS, 32'h10, OKAY);

    // an event in the cycle of a clear of its bit keeps the bit
    event_irq = 4'b0001;
    @(negedge clk);
    event_irq = 4'b0000;
    fork
      write_expect(IRQ_STATUS, 32'h08, OKAY);
      begin
        while (!(dut.local_valid && dut.local_write && dut.csr.req_addr_r == IRQ_STATUS))
          @(negedge clk);
        event_irq = 4'b0001;
        @(negedge clk);
        event_irq = 4'b0000;
      end
    join
    read_expect(IRQ_STATUS, 32'h08);
    write_expect(IRQ_STATUS, 32'h1F, OKAY);
    read_expect(IRQ_STATUS, 0);
    write_expect(IRQ_ENABLE, 0, OKAY);
  endtask

  // ring full: the consumer stops and the front end has to wait
  task automatic ring_full();
    int written_before;
    consumer_on = 1'b0;
    for (int i = 0; i < cq_size + 3; i++) begin
      descriptor_s d;
      d = good_descriptor(free_tags[$urandom_range(free_tags.size() - 1)]);
      submit(d);
    end
    repeat (600) @(negedge clk);
    written_before = writes_issued;
    if (occupancy() != cq_size - 1 || expected_completions.size() < cq_size)
      fail("ring-full test did not fill the ring");
    repeat (200) @(negedge clk);
    if (writes_issued != written_before) fail("completion written into a full ring");
    read_expect(CQ_TAIL, 32'((cq_head + cq_size - 1) % cq_size));
    consumer_on = 1'b1;
    wait_until_drained("ring full");
  endtask

  // Hands one completion to the front end when the block is otherwise idle. Without a reset it
  // returns the cycles from the handoff to the code-version release of the job. With reset_after
  // set, reset is asserted that many cycles after the handoff and the block is set up again.
  task automatic release_trial(input int reset_after, output int delay);
    descriptor_s d;
    d = good_descriptor(free_tags[$urandom_range(free_tags.size() - 1)]);
    d.hold = 1'b1;
    submit(d);
    while (expected_jobs.size() != 0) @(negedge clk);
    if (reset_after > 0) csr_acquire();
    release_hold(d.tag);
    do @(posedge clk); while (!cpl_valid);
    delay = 0;
    if (reset_after > 0) begin
      repeat (reset_after - 1) @(posedge clk);
      #1 rst_n = 1'b0;
      repeat (3) @(posedge clk);
      reset_models();
      first_cycle_access();
      check_reset_values_after_access();
      commit_codes();
      configure_rings();
    end else begin
      do begin
        @(posedge clk);
        delay++;
      end while (!release_valid && delay < 100);
      if (!release_valid) fail("no code-version release after a completion");
      wait_until_drained("release timing");
    end
  endtask

  // The release pulse follows the completion write by a cycle, so a reset starting in any cycle
  // up to it must keep the pulse low.
  task automatic reset_at_release();
    int delay;
    int unused;
    release_trial(0, delay);
    $display("%s: code-version release %0d cycles after the completion handoff", NAME, delay);
    for (int k = 1; k <= delay + 1; k++) release_trial(k, unused);
    random_traffic(10, "after resets at the release");
  endtask

  task automatic reset_in_traffic();
    // traffic in flight, then reset
    for (int i = 0; i < 6; i++) begin
      descriptor_s d;
      d = good_descriptor(free_tags[$urandom_range(free_tags.size() - 1)]);
      submit(d);
    end
    repeat ($urandom_range(5, 40)) @(negedge clk);
    consumer_on = 1'b0;
    csr_acquire();
    @(posedge clk);
    #1 rst_n = 1'b0;
    repeat ($urandom_range(2, 5)) @(posedge clk);
    reset_models();
    first_cycle_access();
    consumer_on = 1'b1;
  endtask

  // An AXI4-Lite read and write are presented in the first cycle after reset. The caller holds the
  // register port.
  task automatic first_cycle_access();
    @(negedge clk);
    csr_arvalid = 1'b1;
    csr_araddr = ID;
    csr_awvalid = 1'b1;
    csr_awaddr = ITER_MAX;
    csr_wvalid = 1'b1;
    csr_wdata = 32'd17;
    @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);
    if (!csr_arready || !csr_awready || !csr_wready)
      fail("register access not taken in the first cycle after reset");
    @(negedge clk);
    csr_arvalid = 1'b0;
    csr_awvalid = 1'b0;
    csr_wvalid = 1'b0;
    csr_rready = 1'b1;
    csr_bready = 1'b1;
    fork
      begin
        while (!csr_rvalid) @(posedge clk);
        if (csr_rdata !== 32'h4B53_0100 || csr_rresp !== OKAY) fail("first read after reset");
      end
      begin
        while (!csr_bvalid) @(posedge clk);
        if (csr_bresp !== OKAY) fail("first write after reset");
      end
    join
    @(negedge clk);
    csr_rready = 1'b0;
    csr_bready = 1'b0;
    csr_release();
    read_expect(ITER_MAX, 17);
    iter_max_model = 17;
  endtask

  initial begin
    reset_models();
    repeat (4) @(posedge clk);
    @(posedge clk) #1 rst_n = 1'b1;

    check_reset_values();
    check_register_access();
    unaligned_access();
    read_waits_for_write();
    commit_codes();
    configure_rings();

    every_cause();
    budget_rule();
    random_traffic(150, "random traffic");
    fetch_error();
    ring_reset();
    completion_error();
    fetch_exokay();
    completion_exokay();
    ring_move();
    ring_move_past_size();
    interrupts();
    ring_full();

    // job stalls and a code table that changes between batches
    job_ready_percent = 15;
    @(negedge clk);
    set_version(0, 1'b1, 1);
    set_version(2, 1'b1, 1);
    random_traffic(40, "slow sequencer");
    job_ready_percent = 70;

    // commits of codes 0 and 1 while their descriptors are being checked
    flip_versions = 1'b1;
    random_traffic(80, "version changes");
    flip_versions = 1'b0;

    reset_at_release();
    reset_in_traffic();
    check_reset_values_after_access();
    commit_codes();
    configure_rings();
    random_traffic(60, "after reset");

    for (int c = 0; c < NUM_CODES; c++)
      for (int v = 0; v < NUM_VERSIONS; v++)
        if (binds[c][v] != 0) fail($sformatf("code %0d version %0d still bound", c, v));
    begin
      logic [31:0] value;
      read_value(STATUS, value);
      if (value !== 32'h4) fail($sformatf("STATUS %h at the end, expected idle", value));
      read_value(JOBS_COMPLETED, value);
      if (value != 32'(consumed)) fail($sformatf("JOBS_COMPLETED %0d, %0d consumed", value,
                                                   consumed));
    end
    $display("%s: %0d jobs, %0d rejections, %0d entries consumed, %0d cycles", NAME, jobs_seen,
             rejections_seen, consumed, cycle);
    if (errors == 0) $display("PASS %s", NAME);
    else $display("FAIL %s %0d errors", NAME, errors);
    $finish;
  end

  task automatic check_reset_values_after_access();
    read_expect(CTRL, 0);
    read_expect(SQ_SIZE, 6);
    read_expect(CQ_PHASE, 1);
    read_expect(JOBS_ACCEPTED, 0);
    read_expect(IRQ_STATUS, 0);
    read_expect(STATUS, 32'h4);
    consumed = 0;
  endtask

endmodule
