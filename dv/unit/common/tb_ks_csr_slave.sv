module tb_ks_csr_slave;
  import ks_pkg::*;

  localparam logic [3:0] REGION = 4'h3;
  localparam int REQUESTS = 4000;
  localparam int WATCHDOG = 200 * REQUESTS;
  localparam int UNANSWERED_CYCLES = 6;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  int                        cycle = 0;
  int                        errors = 0;
  csr_req_t                  req = '0;
  csr_rsp_t                  rsp;
  logic                      selected;
  logic                      ready;
  bit                        ready_draw = 1'b0;
  logic                      access;
  logic                      respond;
  logic                      respond_error;
  logic     [CSR_DATA_W-1:0] respond_data;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "tb_ks_csr_slave: watchdog at cycle %0d", cycle);
  end

  assign selected = req.addr[CSR_ADDR_W-1-:4] == REGION;

  ks_csr_slave dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_csr_req (req),
      .o_csr_rsp (rsp),
      .i_selected(selected),
      .i_ready   (ready),
      .o_access  (access),
      .i_respond (respond),
      .i_error   (respond_error),
      .i_rdata   (respond_data)
  );

  // Region side: an access is answered in its own cycle or one to three cycles later, with a drawn
  // error and drawn data, which are also driven while no answer is due. The answer state changes
  // by nonblocking assignment to avoid a race with the slave's registers.
  bit                    immediate = 1'b0;
  int                    pending = -1;
  logic                  answer_error = 1'b0;
  logic [CSR_DATA_W-1:0] answer_data = '0;
  int                    accesses = 0;
  logic                  expect_error;
  logic [CSR_DATA_W-1:0] expect_data;

  // a region takes no access while one is waiting for its answer
  always_comb begin
    ready = ready_draw && pending < 0;
    respond = rst_n && (pending == 0 || (pending < 0 && access && immediate));
    respond_error = answer_error;
    respond_data = answer_data;
  end

  always @(negedge clk) begin
    ready_draw <= $urandom_range(3) != 0;
    immediate <= $urandom_range(1);
    answer_error <= $urandom_range(3) == 0;
    answer_data <= CSR_DATA_W'($urandom);
  end

  always @(posedge clk) begin
    if (respond) begin
      expect_error = respond_error;
      expect_data  = respond_error || req.write ? '0 : respond_data;
    end
    if (!rst_n) begin
      pending <= -1;
    end else begin
      if (access) accesses++;
      if (pending == 0) pending <= -1;
      else if (pending > 0) pending <= pending - 1;
      else if (access && !immediate) pending <= $urandom_range(2);
    end
  end

  // Master side and checks: each request is held until its acknowledge, and one outside the region
  // is dropped unanswered after a few cycles.
  int acks = 0;
  int selected_requests = 0;
  int expected_accesses = 0;
  bit answered;

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      $error("tb_ks_csr_slave: %s at cycle %0d", message, cycle);
      errors++;
    end
  endtask

  task automatic run_request(input bit resets);
    int waited;
    bit in_region;
    @(negedge clk);
    req.valid = 1'b1;
    req.write = $urandom_range(1);
    req.addr  = {($urandom_range(2) == 0 ? 4'h5 : REGION), 12'($urandom)};
    req.wdata = CSR_DATA_W'($urandom);
    in_region = req.addr[CSR_ADDR_W-1-:4] == REGION;
    if (in_region) selected_requests++;
    answered = 1'b0;
    waited   = 0;
    while (!answered) begin
      @(posedge clk);
      #1;
      if (resets && !rsp.ack && $urandom_range(199) == 0) begin
        @(negedge clk) rst_n = 1'b0;
        @(posedge clk);
        #1 check(!rsp.ack, "acknowledge in reset");
        @(negedge clk) rst_n = 1'b1;
        req.valid = 1'b0;
        if (in_region) selected_requests--;
        accesses = expected_accesses;
        return;
      end
      if (rsp.ack) begin
        check(in_region, "acknowledge outside the region");
        check(rsp.error === expect_error, "error differs");
        check(rsp.rdata === expect_data, "read data differs");
        acks++;
        expected_accesses++;
        answered = 1'b1;
      end else begin
        check(rsp.error === 1'b0 && rsp.rdata === '0, "response not quiet without acknowledge");
        waited++;
        // A read carries no data, and the front end loads a write beat into the request's data
        // while a read waits.
        if (!req.write && $urandom_range(1)) req.wdata = CSR_DATA_W'($urandom);
        if (!in_region && waited == UNANSWERED_CYCLES) answered = 1'b1;
      end
    end
    // a registered master drops the request at the next edge, another one at once
    if ($urandom_range(1)) begin
      @(posedge clk);
      #1;
    end
    req.valid = 1'b0;
    req.addr  = 'x;
    repeat ($urandom_range(2)) @(negedge clk);
  endtask

  initial begin
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    for (int i = 0; i < REQUESTS; i++) run_request(i >= REQUESTS / 2);
    repeat (4) @(posedge clk);
    check(acks == selected_requests, $sformatf(
          "%0d acknowledges for %0d requests", acks, selected_requests));
    check(accesses == expected_accesses, $sformatf(
          "%0d accesses for %0d acknowledges", accesses, expected_accesses));
    $display("tb_ks_csr_slave: %0d requests in the region, %0d acknowledged", selected_requests,
             acks);
    if (errors == 0) $display("PASS tb_ks_csr_slave");
    else $display("FAIL tb_ks_csr_slave %0d errors", errors);
    $finish;
  end

endmodule
