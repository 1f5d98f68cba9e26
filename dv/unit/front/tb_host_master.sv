module tb_host_master;
  import ks_pkg::*;

  localparam int CLIENTS = 2;
  localparam int BEAT_BYTES = 32;
  localparam int PAGE_BYTES = 4096;
  localparam int BURSTS_PER_PHASE = 120;
  localparam int WATCHDOG = 200000;
  localparam int DRAIN_LIMIT = 5000;
  localparam logic [HOST_ID_W-1:0] READ_ID = 4'd0;

  typedef enum int {
    FREE,
    ADDRESS_WAITS_FOR_DATA,
    DATA_WAITS_FOR_ADDRESS,
    STALLS,
    RESPONSE_BACKPRESSURE,
    RESET_IN_TRAFFIC
  } phase_e;

  localparam int PHASES = 6;

  class burst_c;
    longint unsigned addr;
    int              len;
    logic [255:0]    data[16];
    logic [31:0]     strb[16];
  endclass

  typedef struct {
    int           client;
    logic [255:0] data;
    logic [31:0]  strb;
  } beat_t;

  typedef struct {
    logic [HOST_ID_W-1:0] id;
    longint unsigned      addr;
    int                   len;
  } address_t;

  typedef struct {
    logic [1:0] resp;
    int         due;
  } response_t;

  typedef struct {
    logic [255:0] data;
    logic [31:0]  strb;
    logic         last;
  } wbeat_t;

  typedef struct {
    logic [255:0] data;
    logic [1:0]   resp;
    logic         last;
  } rbeat_t;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  int     cycle = 0;
  int     errors = 0;
  phase_e phase = FREE;
  bit     generate_on = 1'b0;
  bit     force_present = 1'b0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "tb_host_master: watchdog at cycle %0d", cycle);
  end

  // clients
  logic                         rd_addr_valid = 1'b0;
  logic                         rd_addr_ready;
  axi_addr_t                    rd_addr = '0;
  logic                         rd_data_valid;
  axi_rdata_t                   rd_data;
  logic                         wr_addr_valid      [CLIENTS];
  logic                         wr_addr_ready      [CLIENTS];
  axi_addr_t                    wr_addr            [CLIENTS];
  logic                         wr_data_valid      [CLIENTS];
  logic                         wr_data_ready      [CLIENTS];
  axi_wdata_t                   wr_data            [CLIENTS];
  logic                         wr_resp_valid      [CLIENTS];
  logic                         wr_resp_ready      [CLIENTS];
  logic       [            1:0] wr_resp            [CLIENTS];

  // AXI4 slave side
  logic                         awvalid;
  logic                         awready = 1'b0;
  logic       [  HOST_ID_W-1:0] awid;
  logic       [     ADDR_W-1:0] awaddr;
  logic       [            7:0] awlen;
  logic       [            2:0] awsize;
  logic       [            1:0] awburst;
  logic                         wvalid;
  logic                         wready = 1'b0;
  logic       [HOST_DATA_W-1:0] wdata;
  logic     [HOST_DATA_W/8-1:0] wstrb;
  logic                         wlast;
  logic                         bvalid = 1'b0;
  logic                         bready;
  logic       [  HOST_ID_W-1:0] bid = '0;
  logic       [            1:0] bresp = '0;
  logic                         arvalid;
  logic                         arready = 1'b0;
  logic       [  HOST_ID_W-1:0] arid;
  logic       [     ADDR_W-1:0] araddr;
  logic       [            7:0] arlen;
  logic       [            2:0] arsize;
  logic       [            1:0] arburst;
  logic                         rvalid = 1'b0;
  logic                         rready;
  logic       [  HOST_ID_W-1:0] rid = '0;
  logic       [HOST_DATA_W-1:0] rdata = '0;
  logic       [            1:0] rresp = '0;
  logic                         rlast = 1'b0;

  ks_host_master dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_rd_addr_valid (rd_addr_valid),
      .o_rd_addr_ready (rd_addr_ready),
      .i_rd_addr       (rd_addr),
      .o_rd_data_valid (rd_data_valid),
      .i_rd_data_ready (1'b1),
      .o_rd_data       (rd_data),
      .i_wr0_addr_valid(wr_addr_valid[0]),
      .o_wr0_addr_ready(wr_addr_ready[0]),
      .i_wr0_addr      (wr_addr[0]),
      .i_wr0_data_valid(wr_data_valid[0]),
      .o_wr0_data_ready(wr_data_ready[0]),
      .i_wr0_data      (wr_data[0]),
      .o_wr0_resp_valid(wr_resp_valid[0]),
      .i_wr0_resp_ready(wr_resp_ready[0]),
      .o_wr0_resp      (wr_resp[0]),
      .i_wr1_addr_valid(wr_addr_valid[1]),
      .o_wr1_addr_ready(wr_addr_ready[1]),
      .i_wr1_addr      (wr_addr[1]),
      .i_wr1_data_valid(wr_data_valid[1]),
      .o_wr1_data_ready(wr_data_ready[1]),
      .i_wr1_data      (wr_data[1]),
      .o_wr1_resp_valid(wr_resp_valid[1]),
      .i_wr1_resp_ready(wr_resp_ready[1]),
      .o_wr1_resp      (wr_resp[1]),
      .o_m_awvalid     (awvalid),
      .i_m_awready     (awready),
      .o_m_awid        (awid),
      .o_m_awaddr      (awaddr),
      .o_m_awlen       (awlen),
      .o_m_awsize      (awsize),
      .o_m_awburst     (awburst),
      .o_m_wvalid      (wvalid),
      .i_m_wready      (wready),
      .o_m_wdata       (wdata),
      .o_m_wstrb       (wstrb),
      .o_m_wlast       (wlast),
      .i_m_bvalid      (bvalid),
      .o_m_bready      (bready),
      .i_m_bid         (bid),
      .i_m_bresp       (bresp),
      .o_m_arvalid     (arvalid),
      .i_m_arready     (arready),
      .o_m_arid        (arid),
      .o_m_araddr      (araddr),
      .o_m_arlen       (arlen),
      .o_m_arsize      (arsize),
      .o_m_arburst     (arburst),
      .i_m_rvalid      (rvalid),
      .o_m_rready      (rready),
      .i_m_rid         (rid),
      .i_m_rdata       (rdata),
      .i_m_rresp       (rresp),
      .i_m_rlast       (rlast)
  );

  // read data is a function of the address, so the client can check it without the slave
  function automatic logic [255:0] memory_word(input longint unsigned addr);
    logic [255:0] word;
    longint unsigned x;
    x = addr ^ 64'h9E37_79B9_7F4A_7C15;
    for (int i = 0; i < 4; i++) begin
      x = x ^ (x << 13);
      x = x ^ (x >> 7);
      x = x ^ (x << 17);
      word[64*i+:64] = x;
    end
    return word;
  endfunction

  function automatic int random_gap(input int busy_percent);
    return ($urandom_range(99) < busy_percent) ? 0 : $urandom_range(1, 6);
  endfunction

  // Each client writes a region of its own and never writes one address twice, so the slave can
  // look every beat up by its address.
  beat_t expected_beat[longint unsigned];
  int    phase_start_cycle;

  function automatic longint unsigned next_burst_address(ref longint unsigned cursor,
                                                         input int len);
    longint unsigned addr;
    cursor += BEAT_BYTES * $urandom_range(0, 3);
    if ((cursor % PAGE_BYTES) + (len + 1) * BEAT_BYTES > PAGE_BYTES)
      cursor = (cursor / PAGE_BYTES + 1) * PAGE_BYTES;
    addr = cursor;
    cursor += (len + 1) * BEAT_BYTES;
    return addr;
  endfunction

  // write clients
  for (genvar c = 0; c < CLIENTS; c++) begin : g_writer
    burst_c          address_queue    [$];
    burst_c          data_queue       [$];
    logic   [   1:0] expected_response[$];
    int              beat = 0;
    int              data_wait = 0;
    int              generated = 0;
    int              granted = 0;
    int              answered = 0;
    int              resp_stall = 0;
    int              most_outstanding = 0;
    bit              address_taken = 1'b0;
    bit              data_taken = 1'b0;
    longint unsigned cursor;

    initial begin
      wr_addr_valid[c] = 1'b0;
      wr_addr[c] = '0;
      wr_data_valid[c] = 1'b0;
      wr_data[c] = '0;
      wr_resp_ready[c] = 1'b0;
      cursor = (longint'(c) + 1) << 40;
    end

    always @(posedge clk) begin
      address_taken = rst_n && wr_addr_valid[c] && wr_addr_ready[c];
      data_taken = rst_n && wr_data_valid[c] && wr_data_ready[c];
      if (!rst_n) begin
        if (wr_addr_ready[c] || wr_data_ready[c] || wr_resp_valid[c]) begin
          $error("client %0d: handshake open in reset", c);
          errors++;
        end
      end else begin
        if (wr_addr_valid[c] && wr_addr_ready[c]) granted++;
        if (granted - answered > most_outstanding) most_outstanding = granted - answered;
        if (wr_resp_valid[c] && wr_resp_ready[c]) begin
          if (expected_response.size() == 0) begin
            $error("client %0d: response with no burst answered by the slave", c);
            errors++;
          end else begin
            logic [1:0] resp;
            resp = expected_response.pop_front();
            if (wr_resp[c] !== resp) begin
              $error("client %0d: response %0d, slave sent %0d", c, wr_resp[c], resp);
              errors++;
            end
          end
          answered++;
        end
      end
    end

    always @(negedge clk) begin
      if (!rst_n) begin
        wr_addr_valid[c] <= 1'b0;
        wr_data_valid[c] <= 1'b0;
        wr_resp_ready[c] <= 1'b0;
        address_queue.delete();
        data_queue.delete();
        expected_response.delete();
        beat = 0;
        granted = 0;
        answered = 0;
      end else begin
        // retire what the last edge took
        if (address_taken) void'(address_queue.pop_front());
        if (data_taken) begin
          if (beat == data_queue[0].len) begin
            void'(data_queue.pop_front());
            beat = 0;
            data_wait = $urandom_range(0, 4);
          end else begin
            beat++;
          end
        end

        // new bursts, queued on both channels at once so that data may lead the address
        if (generate_on && generated < BURSTS_PER_PHASE && address_queue.size() < 3 &&
            ($urandom_range(99) < 30 || force_present)) begin
          burst_c burst;
          burst = new();
          burst.len = ($urandom_range(3) == 0) ? 15 : $urandom_range(0, 15);
          burst.addr = next_burst_address(cursor, burst.len);
          for (int i = 0; i <= burst.len; i++) begin
            burst.data[i] = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                             $urandom};
            burst.strb[i] = ($urandom_range(3) == 0) ? $urandom : '1;
            expected_beat[burst.addr+BEAT_BYTES*i] = '{c, burst.data[i], burst.strb[i]};
          end
          address_queue.push_back(burst);
          data_queue.push_back(burst);
          generated++;
        end

        // address channel, held until taken
        if (wr_addr_valid[c] && !address_taken) begin
        end else if (address_queue.size() != 0 && ($urandom_range(99) < 60 || force_present)) begin
          wr_addr_valid[c] <= 1'b1;
          wr_addr[c] <= '{addr: address_queue[0].addr, len: 8'(address_queue[0].len)};
        end else begin
          wr_addr_valid[c] <= 1'b0;
        end

        // data channel, with gaps and sometimes ahead of its address
        if (data_wait > 0) data_wait--;
        if (wr_data_valid[c] && !data_taken) begin
        end else if (data_queue.size() != 0 && data_wait == 0 && $urandom_range(99) < 70) begin
          wr_data_valid[c] <= 1'b1;
          wr_data[c] <= '{
              data: data_queue[0].data[beat],
              strb: data_queue[0].strb[beat],
              last: beat == data_queue[0].len
          };
        end else begin
          wr_data_valid[c] <= 1'b0;
        end

        // responses, with long stalls in the stall phase to reach the outstanding limit
        if (resp_stall > 0) begin
          resp_stall--;
          wr_resp_ready[c] <= 1'b0;
        end else if (phase == STALLS && $urandom_range(99) < 2 ||
                     phase == RESPONSE_BACKPRESSURE && $urandom_range(99) < 10) begin
          resp_stall = $urandom_range(20, 120);
          wr_resp_ready[c] <= 1'b0;
        end else begin
          wr_resp_ready[c] <= $urandom_range(99) < 70;
        end
      end
    end
  end

  // read client
  longint unsigned read_queue[$];
  int              read_lens[$];
  longint unsigned read_expected_addr[$];
  rbeat_t          read_sent[$];
  int              read_generated = 0;
  int              read_beats_checked = 0;
  longint unsigned read_cursor = 64'h0000_3000_0000_0000;
  bit              read_taken = 1'b0;

  always @(posedge clk) begin
    read_taken = rst_n && rd_addr_valid && rd_addr_ready;
    if (!rst_n) begin
      if (rd_addr_ready || rd_data_valid) begin
        $error("read client: handshake open in reset");
        errors++;
      end
    end else begin
      if (rd_addr_valid && rd_addr_ready) begin
        for (int i = 0; i <= read_lens[0]; i++)
          read_expected_addr.push_back(read_queue[0] + BEAT_BYTES * i);
      end
      if (rd_data_valid) begin
        if (read_sent.size() == 0 || read_expected_addr.size() == 0) begin
          $error("read client: data beat with no read outstanding");
          errors++;
        end else begin
          rbeat_t          sent;
          longint unsigned addr;
          sent = read_sent.pop_front();
          addr = read_expected_addr.pop_front();
          if (rd_data.data !== memory_word(addr) || rd_data.data !== sent.data) begin
            $error("read client: data at %h differs", addr);
            errors++;
          end
          if (rd_data.resp !== sent.resp || rd_data.last !== sent.last) begin
            $error("read client: resp %0d last %b, slave sent %0d %b", rd_data.resp, rd_data.last,
                   sent.resp, sent.last);
            errors++;
          end
          read_beats_checked++;
        end
      end
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      rd_addr_valid <= 1'b0;
      read_queue.delete();
      read_lens.delete();
      read_expected_addr.delete();
    end else begin
      if (read_taken) begin
        void'(read_queue.pop_front());
        void'(read_lens.pop_front());
      end
      if (generate_on && read_generated < BURSTS_PER_PHASE && read_queue.size() < 2 &&
          ($urandom_range(99) < 30 || force_present)) begin
        int len;
        len = $urandom_range(0, 15);
        read_queue.push_back(next_burst_address(read_cursor, len));
        read_lens.push_back(len);
        read_generated++;
      end
      if (rd_addr_valid && !read_taken) begin
      end else if (read_queue.size() != 0 && ($urandom_range(99) < 60 || force_present)) begin
        rd_addr_valid <= 1'b1;
        rd_addr <= '{addr: read_queue[0], len: 8'(read_lens[0])};
      end else begin
        rd_addr_valid <= 1'b0;
      end
    end
  end

  // slave: write address and data
  address_t  slave_addresses     [$];
  wbeat_t    slave_beats         [$];
  int        slave_beat = 0;
  response_t slave_responses     [CLIENTS][$];
  int        beats_landed = 0;
  int        bursts_landed = 0;
  int        address_ready_percent;
  int        data_ready_percent;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (awvalid || wvalid || arvalid || bready || rready) begin
        $error("master: valid or ready high in reset");
        errors++;
      end
    end else begin
      if (!bready || !rready) begin
        $error("master: bready %b rready %b outside reset", bready, rready);
        errors++;
      end
      if (awvalid && awready) begin
        if (awid != 4'd1 && awid != 4'd2) begin
          $error("master: write id %0d", awid);
          errors++;
        end
        if (awsize != 3'd5 || awburst != 2'd1) begin
          $error("master: write size %0d burst %0d", awsize, awburst);
          errors++;
        end
        slave_addresses.push_back('{awid, awaddr, int'(awlen)});
      end
      if (wvalid && wready) slave_beats.push_back('{wdata, wstrb, wlast});

      // pair beats with addresses in address order
      while (slave_addresses.size() != 0 && slave_beats.size() != 0) begin
        address_t        request;
        wbeat_t          written;
        longint unsigned addr;
        request = slave_addresses[0];
        written = slave_beats.pop_front();
        addr = request.addr + BEAT_BYTES * slave_beat;
        if (!expected_beat.exists(addr)) begin
          $error("slave: beat at %h that no client wrote", addr);
          errors++;
        end else begin
          beat_t expected;
          expected = expected_beat[addr];
          if (int'(request.id) != expected.client + 1) begin
            $error("slave: beat at %h with id %0d from client %0d", addr, request.id,
                   expected.client);
            errors++;
          end
          if (written.data !== expected.data || written.strb !== expected.strb) begin
            $error("slave: beat at %h differs", addr);
            errors++;
          end
          expected_beat.delete(addr);
        end
        if (written.last !== (slave_beat == request.len)) begin
          $error("slave: wlast %b on beat %0d of %0d", written.last, slave_beat, request.len + 1);
          errors++;
        end
        beats_landed++;
        if (slave_beat == request.len) begin
          int client;
          client = int'(request.id) - 1;
          slave_beat = 0;
          void'(slave_addresses.pop_front());
          bursts_landed++;
          if (client >= 0 && client < CLIENTS)
            slave_responses[client].push_back('{($urandom_range(9) == 0) ? 2'd2 : 2'd0,
                                                cycle + $urandom_range(1, 30)});
        end else begin
          slave_beat++;
        end
      end

      if (bvalid && bready) begin
        int client;
        client = int'(bid) - 1;
        g_writer_expect(client, bresp);
      end
    end
  end

  // responses reach the client queues through this task, as generate scopes need constant indices
  task automatic g_writer_expect(input int client, input logic [1:0] resp);
    if (client == 0) g_writer[0].expected_response.push_back(resp);
    else g_writer[1].expected_response.push_back(resp);
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      slave_addresses.delete();
      slave_beats.delete();
      slave_beat = 0;
      for (int c = 0; c < CLIENTS; c++) slave_responses[c].delete();
    end else begin
      case (phase)
        STALLS: begin
          address_ready_percent = 15;
          data_ready_percent = 15;
        end
        RESPONSE_BACKPRESSURE: begin
          address_ready_percent = 95;
          data_ready_percent = 95;
        end
        default: begin
          address_ready_percent = 60;
          data_ready_percent = 70;
        end
      endcase

      // a slave that takes an address only with data, or data only after its address
      if (phase == ADDRESS_WAITS_FOR_DATA)
        awready <= awvalid && wvalid && $urandom_range(99) < address_ready_percent;
      else awready <= $urandom_range(99) < address_ready_percent;
      if (phase == DATA_WAITS_FOR_ADDRESS)
        wready <= slave_addresses.size() != 0 && $urandom_range(99) < data_ready_percent;
      else wready <= $urandom_range(99) < data_ready_percent;

      // one response a cycle, picked at random among the clients whose next one is due
      if (bvalid) void'(slave_responses[int'(bid)-1].pop_front());
      bvalid <= 1'b0;
      begin
        int candidates[$];
        candidates.delete();
        for (int c = 0; c < CLIENTS; c++) begin
          if (slave_responses[c].size() != 0 && slave_responses[c][0].due <= cycle)
            candidates.push_back(c);
        end
        if (candidates.size() != 0 && $urandom_range(99) < 70) begin
          int pick;
          pick = candidates[$urandom_range(candidates.size()-1)];
          bvalid <= 1'b1;
          bid <= 4'(pick + 1);
          bresp <= slave_responses[pick][0].resp;
        end
      end
    end
  end

  // slave: reads
  address_t read_requests[$];
  int       read_beat = 0;
  int       read_due = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (arvalid && arready) begin
        if (arid != READ_ID || arsize != 3'd5 || arburst != 2'd1) begin
          $error("master: read id %0d size %0d burst %0d", arid, arsize, arburst);
          errors++;
        end
        read_requests.push_back('{arid, araddr, int'(arlen)});
      end
      if (rvalid && rready) read_sent.push_back('{rdata, rresp, rlast});
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid <= 1'b0;
      read_requests.delete();
      read_sent.delete();
      read_beat = 0;
    end else begin
      arready <= $urandom_range(99) < ((phase == STALLS) ? 15 : 60);
      if (rvalid) begin
        if (rlast) begin
          void'(read_requests.pop_front());
          read_beat = 0;
          read_due = cycle + $urandom_range(0, 20);
        end else begin
          read_beat++;
        end
      end
      if (read_requests.size() != 0 && cycle >= read_due && $urandom_range(99) < 60) begin
        longint unsigned addr;
        addr = read_requests[0].addr + BEAT_BYTES * read_beat;
        rvalid <= 1'b1;
        rid <= READ_ID;
        rdata <= memory_word(addr);
        rresp <= ($urandom_range(19) == 0) ? 2'd2 : 2'd0;
        rlast <= read_beat == read_requests[0].len;
      end else begin
        rvalid <= 1'b0;
      end
    end
  end

  // master side handshakes hold their payload
  logic [HOST_ID_W+ADDR_W+8-1:0] aw_held;
  logic [HOST_ID_W+ADDR_W+8-1:0] ar_held;
  logic [HOST_DATA_W+HOST_DATA_W/8:0] w_held;
  logic aw_waiting = 1'b0;
  logic ar_waiting = 1'b0;
  logic w_waiting = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (aw_waiting && (!awvalid || {awid, awaddr, awlen} !== aw_held)) begin
        $error("master: write address dropped or changed before it was taken");
        errors++;
      end
      if (ar_waiting && (!arvalid || {arid, araddr, arlen} !== ar_held)) begin
        $error("master: read address dropped or changed before it was taken");
        errors++;
      end
      if (w_waiting && (!wvalid || {wdata, wstrb, wlast} !== w_held)) begin
        $error("master: write data dropped or changed before it was taken");
        errors++;
      end
    end
    aw_waiting <= rst_n && awvalid && !awready;
    ar_waiting <= rst_n && arvalid && !arready;
    w_waiting <= rst_n && wvalid && !wready;
    aw_held <= {awid, awaddr, awlen};
    ar_held <= {arid, araddr, arlen};
    w_held <= {wdata, wstrb, wlast};
  end

  // first cycle after reset: every client presents at once and must be taken
  bit first_cycle_check = 1'b0;

  always @(posedge clk) begin
    if (first_cycle_check && rst_n) begin
      first_cycle_check <= 1'b0;
      if (!(wr_addr_valid[0] && wr_addr_ready[0] || wr_addr_valid[1] && wr_addr_ready[1])) begin
        $error("first cycle after reset: no write address taken");
        errors++;
      end
      if (!(rd_addr_valid && rd_addr_ready)) begin
        $error("first cycle after reset: read address not taken");
        errors++;
      end
    end
  end

  function automatic bit drained();
    return g_writer[0].address_queue.size() == 0 && g_writer[0].data_queue.size() == 0 &&
        g_writer[1].address_queue.size() == 0 && g_writer[1].data_queue.size() == 0 &&
        g_writer[0].granted == g_writer[0].answered &&
        g_writer[1].granted == g_writer[1].answered && read_queue.size() == 0 &&
        read_expected_addr.size() == 0 && expected_beat.size() == 0;
  endfunction

  task automatic start_phase(input phase_e next);
    phase = next;
    g_writer[0].generated = 0;
    g_writer[1].generated = 0;
    read_generated = 0;
    generate_on = 1'b1;
  endtask

  task automatic wait_drained(input string name);
    int waited;
    waited = 0;
    while (g_writer[0].generated < BURSTS_PER_PHASE || g_writer[1].generated < BURSTS_PER_PHASE ||
           read_generated < BURSTS_PER_PHASE)
      @(negedge clk);
    generate_on = 1'b0;
    while (!drained() && waited < DRAIN_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (!drained()) begin
      $error("%s: traffic did not drain (%0d beats unwritten, responses %0d/%0d and %0d/%0d)",
             name, expected_beat.size(), g_writer[0].answered, g_writer[0].granted,
             g_writer[1].answered, g_writer[1].granted);
      errors++;
    end
  endtask

  initial begin
    int landed_before;
    repeat (3) @(posedge clk);
    @(posedge clk) #1 rst_n = 1'b1;

    for (int p = 0; p < PHASES; p++) begin
      start_phase(phase_e'(p));
      if (phase == RESET_IN_TRAFFIC) begin
        repeat (300) @(negedge clk);
        landed_before = beats_landed;
        @(posedge clk) #1 rst_n = 1'b0;
        generate_on = 1'b0;
        repeat ($urandom_range(2, 6)) @(posedge clk);
        expected_beat.delete();

        // every client has a request queued when reset ends
        @(negedge clk);
        g_writer[0].generated = 0;
        g_writer[1].generated = 0;
        read_generated = 0;
        generate_on = 1'b1;
        @(posedge clk) #1 rst_n = 1'b1;
        first_cycle_check = 1'b1;
        force_present = 1'b1;
        @(negedge clk);
        #1 force_present = 1'b0;
        if (landed_before == 0) begin
          $error("reset phase: no traffic before the reset");
          errors++;
        end
      end
      wait_drained(phase.name());
    end

    // bursts back up to the response queues while the clients hold their responses
    for (int c = 0; c < CLIENTS; c++) begin
      if ((c == 0 ? g_writer[0].most_outstanding : g_writer[1].most_outstanding) < 8) begin
        $error("client %0d never had 8 bursts outstanding", c);
        errors++;
      end
    end
    if (bursts_landed < PHASES * CLIENTS * BURSTS_PER_PHASE / 2 || read_beats_checked == 0) begin
      $error("too little traffic: %0d bursts landed, %0d read beats", bursts_landed,
             read_beats_checked);
      errors++;
    end
    $display("tb_host_master: %0d bursts and %0d beats written, %0d read beats, %0d cycles",
             bursts_landed, beats_landed, read_beats_checked, cycle);
    if (errors == 0) $display("PASS tb_host_master");
    else $display("FAIL tb_host_master %0d errors", errors);
    $finish;
  end

endmodule
