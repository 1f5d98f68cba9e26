class ks_host_memory;
  virtual ks_tb_if vif;
  ks_random rng;
  ks_scoreboard sb;

  bit [255:0] lines[longint unsigned];

  // backpressure and latency
  int aw_ready_percent = 100;
  int w_ready_percent = 100;
  int ar_ready_percent = 100;
  int r_gap_percent = 0;
  int read_delay_min = 4;
  int read_delay_max = 4;
  int write_delay_min = 2;
  int write_delay_max = 2;
  int completion_delay = 0;

  // error injection, by 32-byte line
  bit read_error[longint unsigned];
  bit write_error[longint unsigned];

  // EXOKAY in place of OKAY, by kind of transfer
  bit exokay_descriptor;
  bit exokay_completion;
  bit exokay_data;

  typedef struct {
    int id;
    longint unsigned addr;
    int len;
    longint unsigned cycle;
  } burst_t;

  typedef struct {
    bit [255:0] data;
    bit [31:0] strb;
    bit last;
  } beat_t;

  typedef struct {
    int id;
    int resp;
    longint unsigned addr;
    int len;
    int bytes;
    int job;
    longint unsigned due;
  } bresp_t;

  typedef struct {
    int id;
    longint unsigned addr;
    int len;
    int beat;
    longint unsigned due;
  } read_t;

  burst_t aw_queue[$];
  beat_t w_queue[$];
  bresp_t b_pending[$];
  read_t r_pending[$];
  bit b_driving;
  bresp_t b_current;
  bit r_driving;
  int bursts_written;
  int bursts_read;
  bit paused;

  function new(virtual ks_tb_if bus, longint unsigned seed);
    vif = bus;
    rng = new(seed);
  endfunction

  // backdoor access
  function void write_byte(longint unsigned addr, bit [7:0] value);
    longint unsigned line = addr >> 5;
    bit [255:0] data = lines.exists(line) ? lines[line] : '0;
    data[8*(addr&31)+:8] = value;
    lines[line] = data;
  endfunction

  function bit [7:0] read_byte(longint unsigned addr);
    longint unsigned line = addr >> 5;
    if (!lines.exists(line)) return 8'h00;
    return lines[line][8*(addr&31)+:8];
  endfunction

  function bit [255:0] read_line(longint unsigned addr);
    longint unsigned line = addr >> 5;
    return lines.exists(line) ? lines[line] : '0;
  endfunction

  function void fill(longint unsigned addr, int bytes, bit [7:0] value);
    for (int i = 0; i < bytes; i++) write_byte(addr + i, value);
  endfunction

  function void set_quiet();
    aw_ready_percent = 100;
    w_ready_percent = 100;
    ar_ready_percent = 100;
    r_gap_percent = 0;
    read_delay_min = 4;
    read_delay_max = 4;
    write_delay_min = 2;
    write_delay_max = 2;
  endfunction

  function void set_busy();
    aw_ready_percent = 40;
    w_ready_percent = 50;
    ar_ready_percent = 40;
    r_gap_percent = 30;
    read_delay_min = 2;
    read_delay_max = 60;
    write_delay_min = 1;
    write_delay_max = 80;
  endfunction

  function void clear_traffic();
    aw_queue.delete();
    w_queue.delete();
    b_pending.delete();
    r_pending.delete();
    b_driving = 0;
    r_driving = 0;
  endfunction

  function void check_burst(string kind, int id, longint unsigned addr, int len, int size,
                            int burst);
    if (size != 5) tb_error($sformatf("host %s id %0d: size %0d, expected 5", kind, id, size));
    if (burst != 1) tb_error($sformatf("host %s id %0d: burst type %0d, expected INCR", kind, id, burst));
    if (len > 15) tb_error($sformatf("host %s id %0d: %0d beats", kind, id, len + 1));
    if (addr[4:0] != 0) tb_error($sformatf("host %s id %0d: address %h not 32-byte aligned", kind, id, addr));
    if ((addr & 'hFFF) + 32 * (len + 1) > 4096)
      tb_error($sformatf("host %s id %0d: burst at %h of %0d beats crosses 4 KiB", kind, id, addr, len + 1));
  endfunction

  function int delay(int low, int high);
    return rng.range(low, high);
  endfunction

  // one clock edge: take the handshakes that just happened, then drive the next cycle
  function void tick();
    if (paused) return;
    if (!vif.rst_n) begin
      clear_traffic();
      vif.m_awready <= 0;
      vif.m_wready <= 0;
      vif.m_arready <= 0;
      vif.m_bvalid <= 0;
      vif.m_rvalid <= 0;
      return;
    end

    if (vif.m_awvalid && vif.m_awready) begin
      burst_t burst;
      burst.id = vif.m_awid;
      burst.addr = vif.m_awaddr;
      burst.len = vif.m_awlen;
      burst.cycle = cycle;
      check_burst("write", burst.id, burst.addr, burst.len, vif.m_awsize, vif.m_awburst);
      if (burst.id != AXI_COMPLETION && burst.id != AXI_DATA)
        tb_error($sformatf("host write with id %0d", burst.id));
      aw_queue.push_back(burst);
    end

    if (vif.m_wvalid && vif.m_wready) begin
      beat_t beat;
      beat.data = vif.m_wdata;
      beat.strb = vif.m_wstrb;
      beat.last = vif.m_wlast;
      w_queue.push_back(beat);
    end
    take_write_bursts();

    if (b_driving && vif.m_bready) begin
      sb.on_write_ack(b_current.id, b_current.bytes, b_current.resp, b_current.job);
      b_driving = 0;
    end

    if (vif.m_arvalid && vif.m_arready) begin
      read_t read;
      read.id = vif.m_arid;
      read.addr = vif.m_araddr;
      read.len = vif.m_arlen;
      read.beat = 0;
      read.due = cycle + delay(read_delay_min, read_delay_max);
      check_burst("read", read.id, read.addr, read.len, vif.m_arsize, vif.m_arburst);
      if (read.id != AXI_DESCRIPTOR) tb_error($sformatf("host read with id %0d", read.id));
      r_pending.push_back(read);
      bursts_read++;
    end

    if (r_driving && vif.m_rready) begin
      r_driving = 0;
      r_pending[0].beat++;
      if (r_pending[0].beat > r_pending[0].len) void'(r_pending.pop_front());
    end

    vif.m_awready <= rng.chance(aw_ready_percent);
    vif.m_wready <= rng.chance(w_ready_percent);
    vif.m_arready <= rng.chance(ar_ready_percent);
    drive_write_response();
    drive_read_data();
  endfunction

  function void take_write_bursts();
    while (aw_queue.size() > 0 && w_queue.size() > aw_queue[0].len) begin
      burst_t burst = aw_queue.pop_front();
      beat_t beats[$];
      bresp_t response;
      bit failed = 0;
      for (int i = 0; i <= burst.len; i++) begin
        beats.push_back(w_queue.pop_front());
        if (beats[i].last != (i == burst.len))
          tb_error($sformatf("host write id %0d at %h: wlast %0d on beat %0d of %0d", burst.id,
                             burst.addr, beats[i].last, i, burst.len + 1));
        if (write_error.exists((burst.addr >> 5) + i)) failed = 1;
      end
      if (!failed) begin
        for (int i = 0; i <= burst.len; i++) begin
          longint unsigned line = (burst.addr >> 5) + i;
          bit [255:0] data = lines.exists(line) ? lines[line] : '0;
          for (int b = 0; b < 32; b++) if (beats[i].strb[b]) data[8*b+:8] = beats[i].data[8*b+:8];
          lines[line] = data;
        end
      end
      bursts_written++;
      response.id = burst.id;
      response.resp = failed ? RESP_SLVERR : RESP_OKAY;
      if (!failed && (burst.id == AXI_COMPLETION ? exokay_completion : exokay_data)) response.resp = RESP_EXOKAY;
      response.addr = burst.addr;
      response.len = burst.len;
      response.bytes = 0;
      foreach (beats[i]) response.bytes += $countones(beats[i].strb);
      response.job = sb.on_write_burst(burst.id, burst.addr, burst.len, burst.cycle, beats,
                                       response.resp);
      response.due = cycle + delay(write_delay_min, write_delay_max);
      if (burst.id == AXI_COMPLETION) response.due += completion_delay;
      // responses of one id keep their order
      foreach (b_pending[i])
        if (b_pending[i].id == response.id && b_pending[i].due >= response.due)
          response.due = b_pending[i].due + 1;
      b_pending.push_back(response);
    end
    if (aw_queue.size() == 0 && w_queue.size() > 16)
      tb_error($sformatf("host: %0d write beats without a write address", w_queue.size()));
  endfunction

  function void drive_write_response();
    if (!b_driving) begin
      int candidates[$];
      foreach (b_pending[i]) begin
        bit first_of_id = 1;
        for (int j = 0; j < i; j++) if (b_pending[j].id == b_pending[i].id) first_of_id = 0;
        if (first_of_id && b_pending[i].due <= cycle) candidates.push_back(i);
      end
      if (candidates.size() > 0) begin
        int pick = candidates[rng.below(candidates.size())];
        b_current = b_pending[pick];
        b_pending.delete(pick);
        b_driving = 1;
      end
    end
    vif.m_bvalid <= b_driving;
    vif.m_bid <= b_driving ? 4'(b_current.id) : 4'(rng.below(16));
    vif.m_bresp <= b_driving ? 2'(b_current.resp) : 2'(rng.below(4));
  endfunction

  function void drive_read_data();
    if (!r_driving && r_pending.size() > 0 && r_pending[0].due <= cycle && !rng.chance(r_gap_percent))
      r_driving = 1;
    if (r_driving) begin
      longint unsigned addr = r_pending[0].addr + 32 * r_pending[0].beat;
      vif.m_rvalid <= 1;
      vif.m_rid <= 4'(r_pending[0].id);
      vif.m_rdata <= read_line(addr);
      vif.m_rresp <= read_error.exists(addr >> 5) ? 2'(RESP_SLVERR) :
                     exokay_descriptor ? 2'(RESP_EXOKAY) : 2'(RESP_OKAY);
      vif.m_rlast <= r_pending[0].beat == r_pending[0].len;
    end else begin
      vif.m_rvalid <= 0;
      vif.m_rlast <= 0;
    end
  endfunction
endclass
