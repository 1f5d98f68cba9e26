class ks_flash_response;
  int id;
  int status;
  longint unsigned due;
  int die_index;
  longint unsigned request_cycle;
  bit hold_page;
  bit owed;
  bit late;
  bit release_die;
  ks_job job;
  int pass;
  int replica;
  bit settle;
  outcome_e outcome;
  bit filler;
endclass

class ks_packet;
  bit [15:0] xfer;
  bit [63:0] beats[$];
  int port;
  longint unsigned due;
  int stall_at = -1;
  longint unsigned stall_until;
  int stall_cycles;
  bit stall_absolute;
  int die_index = -1;
  int end_at;
  longint unsigned request_cycle;
  ks_job job;
  int pass;
  int replica;
  bit settle;
  outcome_e outcome;
  bit behind_stall;
  bit expired;
  bit window;
  longint unsigned end_cycle;
  int bound_timeout = -1;
  int delivered_bound;
  int twin_group = -1;
  bit twin_late;
  longint unsigned start_cycle;
endclass

class ks_flash_backend;
  virtual ks_tb_if vif;
  ks_random rng;
  ks_scoreboard sb;
  build_t build;

  // settings
  int ready_percent = 100;
  int sense_delay_min = 20;
  int sense_delay_max = 60;
  int transfer_delay_min = 10;
  int transfer_delay_max = 40;
  int credit_delay_min = 1;
  int credit_delay_max = 8;
  int beat_gap_percent = 0;
  int timeout = 600000;
  int late_delay_percent = 250;
  int margin = 16;
  int die_sense_delay[int];
  int skew_min[2];
  int skew_max[2];
  bit balance_ports;
  bit paused;

  // Set by a test that offers no response near a packet end, so that the delivery bound takes r
  // as 0. check_ends still fails the test if a response is offered there.
  bit quiet_ends;

  // a die that never answers a sense
  int dead_die = -1;
  int dead_senses;
  int dead_blocked;
  longint unsigned dead_last_sense;

  // credits and request ids
  int dut_credits;
  longint unsigned credit_due[$];
  int last_seq[int];

  // one entry per channel and die
  typedef struct {
    bit busy;
    bit abandoned;
    bit busy_kind;
    int busy_tag;
    longint unsigned busy_cycle;
    bit held;
    bit owed;
    int held_tag;
    int held_replica;
    int held_block;
    int held_page;
    longint unsigned blocked_until;
  } die_t;
  die_t dies[128];

  // issue cycles of expired requests, per die since reset or DIE_UNBLOCK, and of every die since reset
  longint unsigned expiries[int][$];
  longint unsigned expiry_issues[$];

  // cycles with a response offered, and settled packets whose end is still to be checked against
  // the responses offered around it
  longint unsigned response_offers[$];
  ks_packet ends_to_check[$];

  ks_flash_response responses[$];
  bit resp_driving;
  ks_flash_response resp_current;
  longint unsigned resp_offered;

  // While flood is set a response is offered in every cycle, one that the block must drop
  // whenever no answer is due. flood_jobs names the jobs whose ids the dropped ones may take.
  bit flood;
  ks_job flood_jobs[$];
  int flood_turn;
  int flood_taken;

  // cycles with o_fresp_ready low, while watch_ready is set
  bit watch_ready;
  longint unsigned ready_low[$];

  ks_packet waiting[$];
  ks_packet active[4];
  ks_packet twins[$];
  int twin_groups;
  int beat_index[4];
  bit beat_driving[4];

  int requests;
  int senses;
  int transfers;
  int late_responses_sent;
  int dropped_expected;
  int short_sent;
  int long_sent;
  int timeouts_expected;
  int queued_delivered;
  int queued_expired;

  function new(virtual ks_tb_if bus, build_t build_value, longint unsigned seed);
    vif = bus;
    build = build_value;
    rng = new(seed);
    dut_credits = build.credits;
  endfunction

  function void set_quiet();
    ready_percent = 100;
    sense_delay_min = 20;
    sense_delay_max = 60;
    transfer_delay_min = 10;
    transfer_delay_max = 40;
    credit_delay_min = 1;
    credit_delay_max = 8;
    beat_gap_percent = 0;
  endfunction

  function void set_busy();
    ready_percent = 50;
    sense_delay_min = 10;
    sense_delay_max = 400;
    transfer_delay_min = 5;
    transfer_delay_max = 300;
    credit_delay_min = 1;
    credit_delay_max = 1500;
    beat_gap_percent = 25;
  endfunction

  function void reset_state();
    dut_credits = build.credits;
    credit_due.delete();
    last_seq.delete();
    foreach (dies[d]) dies[d] = '{default: 0};
    expiries.delete();
    expiry_issues.delete();
    response_offers.delete();
    ends_to_check.delete();
    responses.delete();
    resp_driving = 0;
    waiting.delete();
    timeouts_expected = 0;
    for (int p = 0; p < 4; p++) begin
      active[p] = null;
      beat_driving[p] = 0;
    end
    twins.delete();
  endfunction

  function void unblock(int die_index);
    if (dies[die_index].abandoned) begin
      dies[die_index].busy = 0;
      dies[die_index].abandoned = 0;
    end
    dies[die_index].blocked_until = 0;
    expiries.delete(die_index);
  endfunction

  function int packet_beats(ks_job job);
    return 3 * ks_code_param(job.code_slot, KS_P_N) / 64;
  endfunction

  // three planes of one replica as delivered, beat 3w + p holds word w of plane p
  function void fill_beats(ks_packet packet, ks_job job, int replica);
    int words = ks_code_param(job.code_slot, KS_P_N) / 64;
    for (int w = 0; w < words; w++)
      for (int p = 0; p < 3; p++)
        packet.beats.push_back({ks_frame_plane_word(job.frame, replica, p, 2 * w + 1),
                                ks_frame_plane_word(job.frame, replica, p, 2 * w)});
  endfunction

  function void tick();
    if (paused) return;
    if (!vif.rst_n) begin
      reset_state();
      vif.freq_ready <= 0;
      vif.fcredit <= 0;
      vif.fresp_valid <= 0;
      vif.s_tvalid <= '0;
      vif.s_tlast <= '0;
      return;
    end

    if (vif.freq_valid && vif.freq_ready) take_request();
    if (vif.fcredit) dut_credits++;
    if (resp_driving && vif.fresp_ready) response_sent();
    if (watch_ready && !vif.fresp_ready) ready_low.push_back(cycle);
    note_response_offer();
    check_ends();
    for (int p = 0; p < build.ports; p++) if (beat_driving[p] && vif.s_tready[p]) beat_sent(p);

    vif.freq_ready <= rng.chance(ready_percent);
    drive_credit();
    drive_response();
    expire_held_packets();
    for (int p = 0; p < build.ports; p++) drive_port(p);
  endfunction

  function void take_request();
    int tag = vif.freq_id[23:16];
    int kind = vif.freq_id[15];
    int replica = vif.freq_id[14];
    int seq = vif.freq_id[13:0];
    int channel = vif.freq_channel;
    int die = vif.freq_die;
    int die_index = channel * 8 + die;
    ks_job job;

    requests++;
    if (dut_credits <= 0) tb_error("flash request issued without a credit");
    dut_credits--;
    if (dut_credits == 0) sb.hit("flash credits exhausted");
    credit_due.push_back(cycle + rng.range(credit_delay_min, credit_delay_max));
    if (kind != vif.freq_kind)
      tb_error($sformatf("flash request id %h: kind bit %0d, port kind %0d", vif.freq_id, kind,
                         vif.freq_kind));
    if (last_seq.exists(tag) && seq != ((last_seq[tag] + 1) & 'h3FFF))
      tb_error($sformatf("flash request of tag %0d: sequence %0d after %0d", tag, seq,
                         last_seq[tag]));
    if (!last_seq.exists(tag) && seq != 0)
      tb_error($sformatf("first flash request of tag %0d since reset has sequence %0d", tag, seq));
    last_seq[tag] = seq;
    if (channel > 15 || die > 7) begin
      tb_error($sformatf("flash request to channel %0d die %0d", channel, die));
      return;
    end

    job = sb.job_of_tag(tag);
    if (job == null) begin
      tb_error($sformatf("flash request id %h for tag %0d, which has no job", vif.freq_id, tag));
      return;
    end
    if (channel != job.channel[replica] || die != job.die[replica] ||
        vif.freq_block != 16'(job.block[replica]) || vif.freq_page != 16'(job.page[replica]))
      tb_error($sformatf("%s replica %0d: request to %0d/%0d/%0d/%0d, descriptor has %0d/%0d/%0d/%0d",
                         job.name(), replica, channel, die, vif.freq_block, vif.freq_page,
                         job.channel[replica], job.die[replica], job.block[replica],
                         job.page[replica]));
    check_die(die_index, kind, job, replica);
    if (kind == 0) take_sense(job, replica, die_index);
    else take_transfer(job, replica, die_index);
  endfunction

  function void check_die(int die_index, int kind, ks_job job, int replica);
    if (dies[die_index].busy && dies[die_index].abandoned &&
        cycle >= dies[die_index].busy_cycle + 5 * longint'(timeout)) begin
      dies[die_index].busy = 0;
      dies[die_index].abandoned = 0;
    end
    if (dies[die_index].busy)
      tb_error($sformatf("%s replica %0d: die %0d already has request of tag %0d outstanding",
                         job.name(), replica, die_index, dies[die_index].busy_tag));
    if (cycle < dies[die_index].blocked_until)
      tb_error($sformatf("%s replica %0d: request to die %0d, blocked for %0d more cycles",
                         job.name(), replica, die_index, dies[die_index].blocked_until - cycle));
    if (kind == 0 && dies[die_index].held && dies[die_index].owed)
      tb_error($sformatf("%s replica %0d: sense to die %0d, which holds the untransferred page of tag %0d",
                         job.name(), replica, die_index, dies[die_index].held_tag));
    if (kind == 1 && !(dies[die_index].held && dies[die_index].owed &&
                       dies[die_index].held_tag == job.tag &&
                       dies[die_index].held_replica == replica))
      tb_error($sformatf("%s replica %0d: transfer from die %0d, which holds no sensed page of it",
                         job.name(), replica, die_index));
    dies[die_index].busy = 1;
    dies[die_index].abandoned = 0;
    dies[die_index].busy_kind = kind;
    dies[die_index].busy_tag = job.tag;
    dies[die_index].busy_cycle = cycle;
  endfunction

  function void abandon(int die_index);
    dies[die_index].abandoned = 1;
    dies[die_index].held = 0;
    block_die(die_index, cycle);
  endfunction

  function void block_die(int die_index, longint unsigned issue);
    dies[die_index].blocked_until = issue + 5 * longint'(timeout);
    expiries[die_index].push_back(issue);
    expiry_issues.push_back(issue);
  endfunction

  // The die is blocked from the expiry of a request until 5 to 5.25 TIMEOUT after its issue,
  // and a pass that meets the block may issue its other sense up to a quarter timeout later.
  function bit blocked_between(int die_index, longint unsigned first, longint unsigned last);
    if (!expiries.exists(die_index)) return 0;
    foreach (expiries[die_index][i])
      if (last + margin >= expiries[die_index][i] + timeout &&
          first <= expiries[die_index][i] + (21 * longint'(timeout) + 3) / 4 + 4 + margin)
        return 1;
    return 0;
  endfunction

  function void blocked_replica(ks_job job, int pass, int replica, longint unsigned first,
                                longint unsigned last);
    int die_index = job.channel[replica] * 8 + job.die[replica];
    if (!blocked_between(die_index, first, last))
      tb_error($sformatf("%s replica %0d: not sensed in pass %0d, but die %0d was not blocked",
                         job.name(), replica, pass, die_index));
    sb.hit("die blocked by an earlier expiry");
    sb.settle(job, pass, replica, OUT_BLOCKED);
  endfunction

  // A pass with neither replica transferred leaves a replica that was never sensed, because its
  // die was blocked. It is settled when the pass is seen to have ended.
  function void settle_unsensed(ks_job job);
    int pass = job.passes_evaluated;
    if (job.model_done) return;
    if (job.pass_open < pass) sb.open_pass(job, pass);
    for (int r = 0; r < 2; r++)
      if (!job.settled[r] && job.sense_count[r] != pass + 1)
        blocked_replica(job, pass, r, job.submit_cycle, cycle);
  endfunction

  // The burst settings of the model are global, so each burst read sets its own and puts the
  // earlier ones back.
  function void read_replica(ks_job job, int replica, int kind, int offsets, int unsigned seed);
    int start = ks_channel_get(KS_CFG_BURST_START);
    int length = ks_channel_get(KS_CFG_BURST_LENGTH);
    if (kind == KS_CH_BURST) begin
      void'(ks_channel_set(KS_CFG_BURST_START, job.burst_start[replica]));
      void'(ks_channel_set(KS_CFG_BURST_LENGTH, job.burst_length[replica]));
      if (job.burst_length[replica] > 0) sb.hit("sense with a burst");
    end
    void'(ks_frame_read(job.frame, replica, kind, job.snr_mdb, offsets, seed));
    void'(ks_channel_set(KS_CFG_BURST_START, start));
    void'(ks_channel_set(KS_CFG_BURST_LENGTH, length));
  endfunction

  function void take_sense(ks_job job, int replica, int die_index);
    int pass = job.sense_count[replica];
    int offsets = vif.freq_offsets;
    longint unsigned pass_start = job.pass_start_cycle;
    plan_e plan;
    ks_flash_response response;
    int kind;

    senses++;
    job.sense_count[replica]++;
    if (pass > 7) begin
      tb_error($sformatf("%s replica %0d: sense of pass %0d", job.name(), replica, pass));
      return;
    end
    if (pass > job.pass_open) begin
      if (!job.model_done && job.passes_evaluated < pass) settle_unsensed(job);
      if (job.model_done)
        tb_error($sformatf("%s: pass %0d sensed after the job's outcome was decided", job.name(),
                           pass));
      else if (job.passes_evaluated != pass)
        tb_error($sformatf("%s: pass %0d sensed before pass %0d settled", job.name(), pass,
                           job.passes_evaluated));
      sb.open_pass(job, pass);
    end else if (pass < job.pass_open) begin
      tb_error($sformatf("%s replica %0d: sense of pass %0d during pass %0d", job.name(), replica,
                         pass, job.pass_open));
    end
    job.sense_cycle[replica] = cycle;
    plan = job.plan[pass][replica];
    if (pass > 0) sb.hit("sense of a later pass");
    foreach (sb.active[tag])
      if (sb.active[tag] != job)
        for (int r = 0; r < 2; r++)
          if (sb.active[tag].channel[r] * 8 + sb.active[tag].die[r] == die_index) sb.hit("die shared by jobs in flight");
    if (plan == PLAN_BLOCKED)
      tb_error($sformatf("%s replica %0d: sense in pass %0d, its die should be blocked",
                         job.name(), replica, pass));
    sb.track.check_sense(job, replica, pass, offsets, pass_start);
    job.sense_offsets[replica] = offsets;

    if (die_index == dead_die) begin
      plan = PLAN_NO_SENSE_RESPONSE;
      dead_senses++;
      dead_last_sense = cycle;
      sb.hit("sense to the dead die");
    end

    kind = plan == PLAN_ERASED ? KS_CH_ERASED :
           plan == PLAN_MISDIRECTED ? KS_CH_MISDIRECTED : job.channel_kind;
    read_replica(job, replica, kind, offsets, job.seed + 7919 * pass + 104729 * replica);

    response = new();
    response.id = vif.freq_id;
    response.die_index = die_index;
    response.request_cycle = cycle;
    response.job = job;
    response.pass = pass;
    response.replica = replica;
    response.due = cycle + rng.range(sense_delay_min, sense_delay_max);
    if (skew_max[replica] > 0) response.due = cycle + rng.range(skew_min[replica], skew_max[replica]);
    if (die_sense_delay.exists(die_index)) response.due = cycle + die_sense_delay[die_index];
    response.status = 0;
    response.hold_page = 1;
    response.owed = 1;
    response.release_die = 1;

    case (plan)
      PLAN_SENSE_FAIL: begin
        response.status = rng.range(1, 3);
        response.hold_page = 0;
        response.settle = 1;
        response.outcome = OUT_SENSE_FAIL;
      end
      PLAN_NO_SENSE_RESPONSE: begin
        abandon(die_index);
        timeouts_expected++;
        sb.settle(job, pass, replica, OUT_TIMEOUT);
        return;
      end
      PLAN_LATE_SENSE_RESPONSE: begin
        abandon(die_index);
        timeouts_expected++;
        response.due = cycle + longint'(timeout) * late_delay_percent / 100;
        response.owed = 0;
        response.late = 1;
        sb.settle(job, pass, replica, OUT_TIMEOUT);
      end
      default: ;
    endcase
    responses.push_back(response);
  endfunction

  function void take_transfer(ks_job job, int replica, int die_index);
    bit [15:0] xfer = vif.freq_xfer;
    int pass = job.pass_open;
    plan_e plan = job.plan[pass < 0 ? 0 : pass][replica];
    ks_packet packet;
    int length;

    transfers++;
    job.transfer_cycle[replica] = cycle;
    job.transfer_id[replica] = vif.freq_id;
    if (pass < 0 || job.sense_count[replica] != pass + 1) begin
      tb_error($sformatf("%s replica %0d: transfer without a sense in this pass", job.name(),
                         replica));
      return;
    end
    if (job.sense_count[1-replica] != pass + 1 && job.plan[pass][1-replica] != PLAN_BLOCKED) begin
      longint unsigned sensed = job.sense_cycle[replica];
      if (job.channel[1-replica] * 8 + job.die[1-replica] == dead_die)
        dead_die_blocked(job, pass, 1 - replica);
      else
        blocked_replica(job, pass, 1 - replica, sensed > timeout / 4 ? sensed - timeout / 4 : 0, sensed);
    end
    if (xfer[15:12] >= build.slots || xfer[11] != replica[0])
      tb_error($sformatf("%s replica %0d: transfer id %h names slot %0d replica %0d", job.name(),
                         replica, xfer, xfer[15:12], xfer[11]));
    foreach (waiting[i])
      if (!waiting[i].settle && waiting[i].stall_at >= 0 && waiting[i].xfer[15:12] == xfer[15:12])
        sb.hit("slot reused under a stalled packet");
    foreach (active[p])
      if (active[p] != null && !active[p].settle && active[p].stall_at >= 0 && active[p].xfer[15:12] == xfer[15:12])
        sb.hit("slot reused under a stalled packet");

    if (plan == PLAN_TRANSFER_FAIL) begin
      ks_flash_response response = new();
      response.id = vif.freq_id;
      response.status = rng.range(1, 3);
      response.due = cycle + rng.range(transfer_delay_min, transfer_delay_max);
      response.die_index = die_index;
      response.request_cycle = cycle;
      response.release_die = 1;
      response.job = job;
      response.pass = pass;
      response.replica = replica;
      response.settle = 1;
      response.outcome = OUT_SENSE_FAIL;
      responses.push_back(response);
      return;
    end
    if (plan == PLAN_NO_PACKET) begin
      abandon(die_index);
      timeouts_expected++;
      sb.settle(job, pass, replica, OUT_TIMEOUT);
      return;
    end

    packet = new();
    packet.xfer = xfer;
    packet.job = job;
    packet.pass = pass;
    packet.replica = replica;
    packet.die_index = die_index;
    packet.request_cycle = cycle;
    packet.settle = 1;
    packet.outcome = OUT_DELIVERED;
    packet.port = balance_ports ? shortest_port() : rng.below(build.ports);
    packet.due = cycle + rng.range(transfer_delay_min, transfer_delay_max);
    fill_beats(packet, job, replica);
    length = packet.beats.size();
    packet.end_at = length - 1;

    // The last beat waits until window_offset cycles after the transfer, which a test may set
    // once the transfer is seen. The judge settles the replica at the completion.
    if (plan == PLAN_WINDOW) begin
      packet.window = 1;
      packet.settle = 0;
      packet.port = shortest_port();
      sb.hit("packet end placed against the expiry");
    end

    case (plan)
      PLAN_SHORT: begin
        int keep = rng.range(1, length - 1);
        while (packet.beats.size() > keep) void'(packet.beats.pop_back());
        packet.end_at = keep - 1;
        packet.outcome = OUT_SHORT;
        short_sent++;
      end
      PLAN_LONG: begin
        int extra = rng.range(1, 6);
        repeat (extra) packet.beats.push_back({rng.word(), rng.word()});
        packet.outcome = OUT_LONG;
        long_sent++;
      end
      PLAN_STALL: begin
        packet.stall_at = rng.range(1, length - 2);
        packet.stall_cycles = rng.range(20, timeout / 4 < 2000 ? timeout / 4 : 2000);
      end
      PLAN_STALL_EXPIRE: begin
        for (int step = 0; step < build.ports; step++)
          if (port_packets((packet.port + step) % build.ports) == 0) begin
            packet.port = (packet.port + step) % build.ports;
            break;
          end
        packet.stall_at = rng.range(1, length - 2);
        packet.stall_absolute = 1;
        packet.stall_until = cycle + 2 * longint'(timeout);
        packet.settle = 0;
        block_die(die_index, cycle);
        timeouts_expected++;
        sb.settle(job, pass, replica, OUT_TIMEOUT);
        dropped_expected++;
      end
      default: ;
    endcase

    if (plan == PLAN_TWIN_PORTS) add_twins(packet, job.twin_port[replica]);

    if (plan != PLAN_STALL_EXPIRE && port_stalled(packet.port)) begin
      packet.behind_stall = 1;
      sb.hit("packet queued behind a stalled one");
    end
    waiting.push_back(packet);

    // an OK response to a transfer is not an answer, the block counts it as late
    if (plan == PLAN_TRANSFER_OK_RESPONSE) begin
      ks_flash_response response = new();
      response.id = vif.freq_id;
      response.status = 0;
      response.due = packet.due + rng.below(length);
      response.die_index = die_index;
      response.job = job;
      response.late = 1;
      responses.push_back(response);
    end

    if (plan == PLAN_DUPLICATE) begin
      ks_packet copy = new();
      copy.xfer = packet.xfer;
      copy.beats = packet.beats;
      copy.job = job;
      copy.pass = pass;
      copy.replica = replica;
      copy.request_cycle = cycle;
      copy.settle = 1;
      copy.outcome = OUT_DELIVERED;
      copy.port = build.ports > 1 && rng.chance(70) ? (packet.port + 1) % build.ports : packet.port;
      copy.due = packet.due + rng.below(length + 40);
      copy.end_at = packet.end_at;
      waiting.push_back(copy);
      dropped_expected++;
      sb.hit("duplicated transfer");
    end
  endfunction

  // The packet goes to the given port, copies of random beats to every other port. The copies on
  // the ports above start in the same cycle as the packet and those below one cycle later, so
  // only the packet itself may be received and every copy is drained.
  function void add_twins(ks_packet packet, int port);
    packet.port = port;
    packet.twin_group = twin_groups++;
    twins.push_back(packet);
    for (int p = 0; p < build.ports; p++) begin
      ks_packet copy;
      if (p == port) continue;
      copy = new();
      copy.xfer = packet.xfer;
      repeat (packet.beats.size()) copy.beats.push_back({rng.word(), rng.word()});
      copy.job = packet.job;
      copy.pass = packet.pass;
      copy.replica = packet.replica;
      copy.request_cycle = packet.request_cycle;
      copy.settle = 0;
      copy.port = p;
      copy.end_at = packet.end_at;
      copy.twin_group = packet.twin_group;
      copy.twin_late = p < port;
      copy.due = copy.twin_late ? '1 : packet.due;
      waiting.push_back(copy);
      twins.push_back(copy);
      dropped_expected++;
    end
  endfunction

  // a group of copies starts once each of its ports is free and each copy that starts first is due
  function bit twins_ready(int group);
    foreach (waiting[i])
      if (waiting[i].twin_group == group &&
          (active[waiting[i].port] != null || !waiting[i].twin_late && waiting[i].due > cycle))
        return 0;
    return 1;
  endfunction

  function int port_packets(int port);
    int count = active[port] != null;
    foreach (waiting[i]) count += waiting[i].port == port;
    return count;
  endfunction

  function bit port_stalled(int port);
    if (active[port] != null && !active[port].settle && active[port].stall_at >= 0) return 1;
    foreach (waiting[i])
      if (waiting[i].port == port && !waiting[i].settle && waiting[i].stall_at >= 0) return 1;
    return 0;
  endfunction

  // Every predicted outcome lies outside the windows of the timeout rule, where the order is
  // free. The back end cannot know whether a packet will be alone on its port, so it takes the
  // bound for a packet behind another, and it takes responses as offered near the end, which
  // gives the bound of r whatever their number.
  function longint unsigned delivered_by(ks_packet packet);
    if (packet.bound_timeout != timeout) begin
      packet.bound_timeout = timeout;
      packet.delivered_bound = ks_expiry_bound(packet.job.code_slot, timeout, build.ports, build.slots, 0,
                                               quiet_ends ? 0 : 1, 0, KS_EB_DELIVERED);
    end
    return packet.request_cycle + longint'(packet.delivered_bound);
  endfunction

  // A close waits 7 + 8n cycles at most, n being the other requests that expire in the quarter
  // timeout up to this expiry. Every request issued from half a timeout before this one to a
  // quarter after it is counted, because any of them can expire in that span.
  function longint unsigned dropped_after(ks_packet packet);
    int others = 0;
    int bound;
    foreach (expiry_issues[i])
      if (expiry_issues[i] != packet.request_cycle &&
          expiry_issues[i] + longint'(timeout) / 2 + 8 >= packet.request_cycle &&
          expiry_issues[i] <= packet.request_cycle + longint'(timeout) / 4 + 8)
        others++;
    bound = ks_expiry_bound(packet.job.code_slot, timeout, build.ports, build.slots, 0, 0, 7 + 8 * others, KS_EB_COUNTED);
    return packet.request_cycle + longint'(bound) + 1;
  endfunction

  // only offers from 64 cycles before the oldest end still to be checked, or before now, are kept
  function void note_response_offer();
    longint unsigned oldest = cycle;
    foreach (ends_to_check[i]) if (ends_to_check[i].end_cycle < oldest) oldest = ends_to_check[i].end_cycle;
    while (response_offers.size() > 0 && response_offers[0] + 64 < oldest) void'(response_offers.pop_front());
    if (vif.fresp_valid) response_offers.push_back(cycle);
  endfunction

  // A packet's end counts up to the end delay after its last beat, which grows by the bound of r
  // if a response is offered from 64 cycles before the beat until then.
  function void check_ends();
    for (int i = ends_to_check.size() - 1; i >= 0; i--) begin
      ks_packet packet = ends_to_check[i];
      int offered = 0;
      int delay;
      foreach (response_offers[k])
        if (response_offers[k] + 64 >= packet.end_cycle && response_offers[k] <= cycle) offered++;
      delay = ks_expiry_bound(packet.job.code_slot, timeout, build.ports, build.slots, 0, offered, 0, KS_EB_DELAY_MAX);
      if (cycle < packet.end_cycle + longint'(delay)) continue;
      if (packet.end_cycle + longint'(delay) > packet.request_cycle + longint'(timeout))
        tb_error($sformatf("%s replica %0d: packet ended %0d cycles after its transfer with %0d responses offered near its end, where the transfer may expire first",
                           packet.job.name(), packet.replica, packet.end_cycle - packet.request_cycle, offered));
      ends_to_check.delete(i);
    end
  endfunction

  // cycles that beats take to stream with the block's own backpressure allowed for
  function longint unsigned stream_bound(int beats);
    return 2 * longint'(beats) + 32;
  endfunction

  function bit transfer_streaming(ks_packet packet);
    for (int p = 0; p < build.ports; p++)
      if (active[p] != null && active[p].job == packet.job && active[p].pass == packet.pass &&
          active[p].replica == packet.replica)
        return 1;
    return 0;
  endfunction

  // A packet that can no longer end before its transfer may expire is held back until the
  // expiry has passed, so the block drains it whole and the replica times out. A held packet
  // that could not end within the lateness limit is never sent.
  function void expire_held_packets();
    foreach (waiting[i]) begin
      ks_packet packet = waiting[i];
      if (!packet.settle || transfer_streaming(packet)) continue;
      if (cycle + stream_bound(packet.end_at + 1) <= delivered_by(packet)) continue;
      expire_transfer(packet);
    end
    // later expiries can lengthen the close, so a held packet's hold is renewed when it is due
    for (int i = waiting.size() - 1; i >= 0; i--)
      if (waiting[i].expired && waiting[i].due <= cycle) begin
        longint unsigned after = dropped_after(waiting[i]);
        if (waiting[i].due < after) waiting[i].due = after;
      end
    for (int i = waiting.size() - 1; i >= 0; i--)
      if (waiting[i].expired && waiting[i].due <= cycle &&
          cycle + stream_bound(waiting[i].beats.size()) >
          waiting[i].request_cycle + 4 * longint'(timeout) - margin) begin
        dropped_expected--;
        sb.hit("expired packet never sent");
        waiting.delete(i);
      end
  endfunction

  function void expire_transfer(ks_packet packet);
    int die_index = packet.job.channel[packet.replica] * 8 + packet.job.die[packet.replica];
    foreach (waiting[i])
      if (waiting[i].settle && waiting[i].job == packet.job && waiting[i].pass == packet.pass &&
          waiting[i].replica == packet.replica) begin
        ks_packet held = waiting[i];
        held.settle = 0;
        held.expired = 1;
        if (held.due < dropped_after(packet)) held.due = dropped_after(packet);
        if (held.outcome == OUT_SHORT) short_sent--;
        if (held.outcome == OUT_LONG) long_sent--;
      end
    dropped_expected++;
    timeouts_expected++;
    if (dies[die_index].busy && dies[die_index].busy_cycle == packet.request_cycle)
      dies[die_index].abandoned = 1;
    dies[die_index].held = 0;
    block_die(die_index, packet.request_cycle);
    if (packet.behind_stall) begin
      queued_expired++;
      sb.hit("packet queued behind a stalled one expired");
    end else begin
      sb.hit("packet expired in its queue");
    end
    sb.settle(packet.job, packet.pass, packet.replica, OUT_TIMEOUT);
  endfunction

  // the port with the fewest packets queued or streaming, ties broken at random
  function int shortest_port();
    int queued[4];
    int best = rng.below(build.ports);
    for (int p = 0; p < build.ports; p++) queued[p] = active[p] != null;
    foreach (waiting[i]) queued[waiting[i].port]++;
    for (int p = 0; p < build.ports; p++) if (queued[p] < queued[best]) best = p;
    return best;
  endfunction

  // The pass skipped the dead die, so it must have been blocked when the other sense went out.
  // The margin of a quarter timeout covers the wait of that sense for a credit.
  function void dead_die_blocked(ks_job job, int pass, int replica);
    longint unsigned latest = dead_last_sense + 5 * longint'(timeout) + 2 * longint'(timeout) / 4;
    dead_blocked++;
    if (dead_senses == 0)
      tb_error($sformatf("%s replica %0d: no sense to the dead die, which has never expired a request",
                         job.name(), replica));
    else if (job.sense_cycle[1-replica] > latest)
      tb_error($sformatf("%s replica %0d: dead die still blocked %0d cycles after its last sense",
                         job.name(), replica, job.sense_cycle[1-replica] - dead_last_sense));
    sb.hit("dead die blocked");
    sb.settle(job, pass, replica, OUT_BLOCKED);
  endfunction

  function void drive_credit();
    int pick = -1;
    foreach (credit_due[i])
      if (credit_due[i] <= cycle) begin
        pick = i;
        break;
      end
    if (pick >= 0) credit_due.delete(pick);
    vif.fcredit <= pick >= 0;
  endfunction

  // Ids that match no outstanding request, taken in turn: a tag above the build's tags, a
  // sequence count far from that of a tag in flight, an OK answer to a transfer and a FAIL
  // answer to a transfer that has expired. A transfer's id is used only within the lateness
  // limit of its issue, and a turn that finds no such job takes an unknown tag.
  function ks_flash_response flood_response();
    ks_flash_response response = new();
    int turn = flood_turn++ % 4;
    ks_job picked[$];
    response.filler = 1;
    foreach (flood_jobs[i]) begin
      ks_job job = flood_jobs[i];
      int replica = job.window_replica;
      bit recent = job.transfer_cycle[replica] != 0 &&
                   cycle + margin < job.transfer_cycle[replica] + 4 * longint'(timeout);
      case (turn)
        1: if (!job.completed && last_seq.exists(job.tag)) picked.push_back(job);
        2: if (recent) picked.push_back(job);
        3: if (recent && job.completed && job.outcome[replica] == OUT_TIMEOUT) picked.push_back(job);
        default: ;
      endcase
    end

    if (picked.size() == 0) begin
      response.id = {8'(rng.range(build.tags, 255)), 16'(rng.word())};
      response.status = rng.below(4);
      sb.hit("flood response of an unknown tag");
    end else begin
      ks_job job = picked[rng.below(picked.size())];
      int replica = job.window_replica;
      if (turn == 1) begin
        response.id = {8'(job.tag), 2'(rng.below(4)), 14'(last_seq[job.tag] ^ 'h2000)};
        response.status = rng.below(4);
        sb.hit("flood response of a tag in flight");
      end else if (turn == 2) begin
        response.id = job.transfer_id[replica];
        response.status = 0;
        sb.hit("flood response OK to a transfer");
      end else begin
        response.id = job.transfer_id[replica];
        response.status = rng.range(1, 3);
        sb.hit("flood response FAIL to an expired transfer");
      end
    end
    return response;
  endfunction

  function void drive_response();
    if (!resp_driving) begin
      int candidates[$];
      foreach (responses[i]) if (responses[i].due <= cycle) candidates.push_back(i);
      if (candidates.size() > 0) begin
        int pick = candidates[rng.below(candidates.size())];
        resp_current = responses[pick];
        responses.delete(pick);
        resp_driving = 1;
      end else if (flood) begin
        resp_current = flood_response();
        resp_driving = 1;
      end
      resp_offered = cycle + 1;
    end
    vif.fresp_valid <= resp_driving;
    vif.fresp_id <= resp_driving ? 24'(resp_current.id) : 24'(rng.word());
    vif.fresp_status <= resp_driving ? 2'(resp_current.status) : 2'(rng.below(4));
  endfunction

  function void response_sent();
    ks_flash_response response = resp_current;
    int d = response.die_index;
    bit current;
    resp_driving = 0;
    if (cycle > resp_offered + 1)
      tb_error($sformatf("flash response %h taken %0d cycles after it was first offered", response.id,
                         cycle - resp_offered));
    if (response.filler) begin
      flood_taken++;
      late_responses_sent++;
      return;
    end
    current = dies[d].busy && dies[d].busy_cycle == response.request_cycle;
    if (response.late) begin
      late_responses_sent++;
      sb.hit("late response");
    end
    if (current && response.release_die) begin
      dies[d].busy = 0;
      dies[d].abandoned = 0;
      dies[d].held = response.hold_page && response.status == 0;
      dies[d].owed = response.owed;
      dies[d].held_tag = response.job.tag;
      dies[d].held_replica = response.replica;
    end
    if (response.settle) sb.settle(response.job, response.pass, response.replica, response.outcome);
  endfunction

  function void drive_port(int port);
    if (active[port] == null) begin
      int candidates[$];
      foreach (waiting[i])
        if (waiting[i].port == port && waiting[i].due <= cycle &&
            (waiting[i].twin_group < 0 || waiting[i].twin_late || twins_ready(waiting[i].twin_group)))
          candidates.push_back(i);
      // a late copy starts exactly one cycle after its group
      foreach (candidates[k])
        if (waiting[candidates[k]].twin_late) begin
          candidates = '{candidates[k]};
          break;
        end
      if (candidates.size() > 0) begin
        int pick = candidates[rng.below(candidates.size())];
        active[port] = waiting[pick];
        waiting.delete(pick);
        beat_index[port] = 0;
      end
    end
    if (!beat_driving[port] && active[port] != null) begin
      ks_packet packet = active[port];
      longint unsigned rest = stream_bound(packet.end_at + 1 - beat_index[port]) + 64;
      bit go = !rng.chance(beat_gap_percent);

      // a packet that must end before its transfer can expire streams without gaps, and a
      // stall that resumes in time is cut short where it would make the packet late
      if (packet.settle && cycle + rest >= delivered_by(packet)) go = 1;
      if (beat_index[port] == packet.stall_at) begin
        if (!packet.stall_absolute) begin
          packet.stall_until = cycle + packet.stall_cycles;
          if (packet.settle && packet.stall_until + rest > delivered_by(packet))
            packet.stall_until = delivered_by(packet) > cycle + rest ? delivered_by(packet) - rest : cycle;
          packet.stall_absolute = 1;
        end
        if (cycle < packet.stall_until || !packet.settle && cycle < dropped_after(packet)) go = 0;
        else begin
          packet.stall_at = -1;
          sb.hit(packet.settle ? "stalled packet resumed" : "stalled packet resumed after expiry");
        end
      end
      if (packet.window)
        go = beat_index[port] != packet.end_at || cycle + 1 >= packet.request_cycle + longint'(packet.job.window_offset);
      if (packet.twin_group >= 0 && beat_index[port] == 0) go = 1;
      if (go) begin
        beat_driving[port] = 1;
        vif.s_tdata[port] <= packet.beats[beat_index[port]];
        vif.s_tuser[port] <= packet.xfer;
        vif.s_tlast[port] <= beat_index[port] == packet.beats.size() - 1;
      end
    end
    vif.s_tvalid[port] <= beat_driving[port];
    if (!beat_driving[port]) begin
      vif.s_tdata[port] <= {rng.word(), rng.word()};
      vif.s_tlast[port] <= rng.chance(50);
    end
  endfunction

  // a long packet ends for the block at its expected length, the rest is drained
  function void beat_sent(int port);
    ks_packet packet = active[port];
    beat_driving[port] = 0;
    beat_index[port]++;
    if (beat_index[port] == 1) packet.start_cycle = cycle;
    if (packet.twin_group >= 0 && !packet.twin_late && beat_index[port] == 1)
      foreach (waiting[i])
        if (waiting[i].twin_group == packet.twin_group && waiting[i].twin_late) waiting[i].due = cycle;
    if (packet.window && beat_index[port] == 1) begin
      packet.job.window_start = cycle;
      packet.job.window_port = port;
    end
    if (beat_index[port] == packet.end_at + 1) begin
      packet.end_cycle = cycle;
      if (packet.window) packet.job.window_end = cycle;
      if (packet.settle) packet.job.end_cycle[packet.replica] = cycle;
      if (packet.settle && cycle > delivered_by(packet))
        tb_error($sformatf("%s replica %0d: packet ended %0d cycles after its transfer, where the transfer may expire first",
                           packet.job.name(), packet.replica, cycle - packet.request_cycle));
      if (packet.settle) ends_to_check.push_back(packet);
      if (packet.settle && packet.behind_stall) begin
        queued_delivered++;
        sb.hit("packet queued behind a stalled one delivered");
      end

      // a copy of a transfer that has ended is only a duplicate to be drained
      if (packet.settle) begin
        foreach (waiting[i])
          if (waiting[i].job == packet.job && waiting[i].pass == packet.pass &&
              waiting[i].replica == packet.replica)
            waiting[i].settle = 0;
        for (int p = 0; p < build.ports; p++)
          if (p != port && active[p] != null && active[p].job == packet.job &&
              active[p].pass == packet.pass && active[p].replica == packet.replica)
            active[p].settle = 0;
      end
      if (packet.die_index >= 0 && dies[packet.die_index].busy &&
          dies[packet.die_index].busy_cycle == packet.request_cycle) begin
        dies[packet.die_index].busy = 0;
        dies[packet.die_index].held = 0;
      end
      if (packet.settle) sb.settle(packet.job, packet.pass, packet.replica, packet.outcome);
    end
    if (beat_index[port] == packet.beats.size()) active[port] = null;
  endfunction
endclass
