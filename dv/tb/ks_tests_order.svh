// The order of a packet end and its transfer's expiry is free inside the window, so the model
// tells from the completion which one the block took.
class ks_window_judge;
  ks_scoreboard sb;
  ks_flash_backend flash;

  function new(ks_scoreboard owner, ks_flash_backend backend);
    sb = owner;
    flash = backend;
  endfunction

  function void settle(ks_job job, bit [255:0] entry);
    int replica = job.window_replica;
    int die_index = job.channel[replica] * 8 + job.die[replica];
    int outcome;

    if (job.passes != 1 || job.pass_open != 0 || job.settled[replica] || !job.settled[1-replica]) begin
      tb_error($sformatf("%s: completion of a window job in pass %0d of %0d with replica %0d settled %0d and the other %0d",
                         job.name(), job.pass_open, job.passes, replica, job.settled[replica],
                         job.settled[1-replica]));
      return;
    end
    outcome = ks_expiry_outcome(job.code_slot, job.frame, job.iterations, replica, job.outcome[1-replica],
                                entry[23:16], entry[47:40], entry[55:48], entry[63:56], entry[79:64],
                                entry[95:80], entry[111:96], entry[127:112], entry[143:128]);
    if (outcome == -2) begin
      tb_error($sformatf("%s: both outcomes of replica %0d give the reported completion", job.name(), replica));
      return;
    end
    if (outcome < 0) begin
      tb_error($sformatf("%s: completion (status %0d, flags %h, excluded %0d) is neither the model's for replica %0d delivered nor timed out",
                         job.name(), entry[23:16], entry[111:96], entry[63:56], replica));
      return;
    end

    // the expiry does not wait for the last beat, so only a delivered replica needs its packet ended
    if (job.window_end == 0 && outcome != OUT_TIMEOUT)
      tb_error($sformatf("%s: completed with replica %0d delivered before its packet ended", job.name(), replica));

    // the test takes DROPPED_PACKETS from the block, since the expiry may come before or after the last beat
    if (outcome == OUT_TIMEOUT) begin
      flash.timeouts_expected++;
      flash.block_die(die_index, job.transfer_cycle[replica]);
    end
    sb.settle(job, 0, replica, outcome_e'(outcome));
  endfunction
endclass

class ks_tests_order extends ks_tests_cal;
  ks_window_judge judge;
  int free_dies[$];

  // The events below move by a few cycles between runs of one frame, so outcomes are held to the
  // timing of the probe run only this far from its bounds.
  int jitter = 4;

  // port events, each as the clock edge of its handshake or change
  bit watching_ports;
  longint unsigned write_accepted;
  longint unsigned write_answered;
  longint unsigned read_accepted;
  longint unsigned read_answered;
  longint unsigned stream_end;
  int stream_ends;
  longint unsigned port_ends[4][$];
  longint unsigned response_offers[$];
  longint unsigned irq_rises[$];

  // rounds of expiry_flood, and its outcomes by region of the timeout rule
  int flood_rounds;
  int flood_tally[3][2];

  function new(ks_env env_value);
    super.new(env_value);
  endfunction

  function bit handles(string name);
    return name inside {"expiry_window", "expiry_flood", "cal_threshold_edge", "cal_derive_start_edge", "cal_derive_end_edge",
                        "cal_enable_edge"};
  endfunction

  task run(string name);
    case (name)
      "expiry_window": expiry_window_test();
      "expiry_flood": expiry_flood_test();
      "cal_threshold_edge": threshold_edge_test();
      "cal_derive_start_edge": derive_start_edge_test();
      "cal_derive_end_edge": derive_end_edge_test();
      "cal_enable_edge": enable_edge_test();
      default: tb_error($sformatf("unknown order test %s", name));
    endcase
  endtask

  // Sampled between edges, so a handshake seen here completes at the next edge and an output
  // seen high for the first time changed at the last one.
  task watch_ports();
    bit write_answer_before = 0;
    bit read_answer_before = 0;
    bit irq_before = 0;
    forever begin
      @(negedge env.vif.clk);
      if (env.vif.csr_awvalid && env.vif.csr_awready) write_accepted = cycle + 1;
      if (env.vif.csr_wvalid && env.vif.csr_wready) write_accepted = cycle + 1;
      if (env.vif.csr_arvalid && env.vif.csr_arready) read_accepted = cycle + 1;
      if (env.vif.csr_bvalid && !write_answer_before) write_answered = cycle;
      if (env.vif.csr_rvalid && !read_answer_before) read_answered = cycle;
      for (int port = 0; port < env.build.ports; port++)
        if (env.vif.s_tvalid[port] && env.vif.s_tready[port] && env.vif.s_tlast[port]) begin
          stream_ends++;
          stream_end = cycle + 1;
          port_ends[port].push_back(cycle + 1);
        end
      if (env.vif.fresp_valid) response_offers.push_back(cycle + 1);
      if (env.vif.irq && !irq_before) irq_rises.push_back(cycle);
      write_answer_before = env.vif.csr_bvalid;
      read_answer_before = env.vif.csr_rvalid;
      irq_before = env.vif.irq;
    end
  endtask

  task start_watching();
    if (!watching_ports) begin
      watching_ports = 1;
      fork
        watch_ports();
      join_none
    end
  endtask

  task order_bring_up();
    bring_up();
    start_watching();
    fw.set_die_class(2, 1, 5);
    fw.set_die_class(6, 3, 6);
  endtask

  // a write placed offset cycles after the anchor, and its window from acceptance to response
  task write_window(longint unsigned anchor, int offset, bit [15:0] addr, bit [31:0] data, output int accepted,
                    output int answered);
    wait_until(anchor + longint'(offset));
    fw.write_ok(addr, data);
    accepted = int'(longint'(write_accepted) - longint'(anchor));
    answered = int'(longint'(write_answered) - longint'(anchor));
  endtask

  // Back-to-back reads until the value differs from the one given. The change lies after the
  // acceptance of the last read of the old value, less a cycle, and no later than the response
  // of the first read of the new one.
  task poll_change(bit [15:0] addr, bit [31:0] mask, bit [31:0] old_value, longint unsigned anchor, int limit,
                   output int low, output int high, output bit seen);
    bit [31:0] value;
    longint unsigned last_old = anchor;
    seen = 0;
    low = 0;
    high = 0;
    while (longint'(cycle) - longint'(anchor) < limit) begin
      fw.read_ok(addr, value);
      if ((value & mask) != (old_value & mask)) begin
        seen = 1;
        low = int'(longint'(last_old) - longint'(anchor)) - 1;
        high = int'(longint'(read_answered) - longint'(anchor));
        return;
      end
      last_old = read_accepted;
    end
  endtask

  // one job alone, anchored at the end of its second packet
  task submit_anchor(ks_job job, string when, output longint unsigned anchor, output bit delivered);
    int ends_before = stream_ends;
    longint unsigned start = cycle;
    fw.submit_one(job);
    while (stream_ends < ends_before + 2 && cycle - start < 40000) @(posedge env.vif.clk);
    delivered = stream_ends >= ends_before + 2;
    anchor = stream_end;
    if (!delivered) tb_error($sformatf("%s: %s delivered %0d packets", when, job.name(), stream_ends - ends_before));
  endtask

  task clear_counts();
    fw.write_ok(R_CAL_CTRL, CAL_CLEAR | (cal.enabled ? CAL_ENABLE : 0));
    void'(ks_cal_clear());
  endtask

  // every derivation ended and its interrupt taken, with the number that ended since irqs
  task wait_quiet(int irqs, string when, output int derivations);
    bit [31:0] status;
    int quiet = 0;
    longint unsigned start = cycle;

    // Two reads in a row must show neither BUSY nor CLAIMED. A frame's add starts its derivation
    // a cycle after CLAIMED falls, and a derivation that ends can start the next a cycle after
    // BUSY falls, so one quiet read may fall between the two.
    do begin
      fw.read_ok(R_CAL_STATUS, status);
      quiet = status[1:0] == 2'b00 ? quiet + 1 : 0;
      yield_csr();
    end while (quiet < 2 && cycle - start < 40000);
    if (quiet < 2) tb_error($sformatf("%s: CAL_STATUS %h, still busy or claimed after %0d cycles", when, status, cycle - start));
    repeat (400) @(posedge env.vif.clk);
    wait_llr_idle(when);
    derivations = fw.irq_seen[4] - irqs;
  endtask

  // CAL_STATUS and CAL_FRAMES against the model, without the 512 counts
  task check_status(string when);
    bit [31:0] value;
    derivation_ends();
    fw.read_ok(R_CAL_STATUS, value);
    if (value[0] != ks_cal_busy() || value[1] || value[31:16] != ks_cal_frames_since())
      tb_error($sformatf("%s: CAL_STATUS %h, model BUSY %0d and %0d frames since the last derivation", when, value,
                         ks_cal_busy(), ks_cal_frames_since()));
    fw.read_ok(R_CAL_FRAMES, value);
    if (value != ks_cal_frames()) tb_error($sformatf("%s: CAL_FRAMES %0d, model %0d", when, value, ks_cal_frames()));
  endtask

  // string literals of two lengths in one conditional lose their text in some simulators
  function string pick(bit choice, string first, string second);
    return choice ? first : second;
  endfunction

  function string window_text(int accepted, int answered);
    return $sformatf("accepted %0d, answered %0d", accepted, answered);
  endfunction

  // two dies of different channels, drawn without repeats until the list runs out
  function void take_dies(ks_job job);
    int first;
    if (free_dies.size() < 16) begin
      free_dies.delete();
      for (int d = 0; d < 128; d++) free_dies.push_back(d);
      for (int i = 127; i > 0; i--) begin
        int j = env.rng.below(i + 1);
        int swap = free_dies[i];
        free_dies[i] = free_dies[j];
        free_dies[j] = swap;
      end
    end
    first = free_dies.pop_front();
    job.channel[0] = first / 8;
    job.die[0] = first % 8;
    foreach (free_dies[i])
      if (free_dies[i] / 8 != first / 8) begin
        job.channel[1] = free_dies[i] / 8;
        job.die[1] = free_dies[i] % 8;
        free_dies.delete(i);
        break;
      end
  endfunction

  function int offers_between(longint unsigned first, longint unsigned last);
    int count = 0;
    foreach (response_offers[i]) count += response_offers[i] >= first && response_offers[i] <= last;
    return count;
  endfunction

  // The rule of section "Timeouts" for the window packet of a job, from what the ports showed: r
  // takes its bound if a response is offered from 64 cycles before the last beat until the end can
  // count, and the close waits at most 7 cycles unless the other replica's end counted before 1
  // TIMEOUT.
  function void window_bounds(ks_job job, int timeout, output int bounds[6], output bit alone, output int offered,
                              output int close_delay);
    int replica = job.window_replica;
    int other = 1 - replica;
    int delay;
    int other_delay;
    alone = 1;
    foreach (port_ends[job.window_port][i])
      if (port_ends[job.window_port][i] < job.window_start && port_ends[job.window_port][i] + 256 >= job.window_start)
        alone = 0;
    offered = 0;
    do begin
      delay = ks_expiry_bound(job.code_slot, timeout, env.build.ports, env.build.slots, alone, offered, 0, KS_EB_DELAY_MAX);
      if (offers_between(job.window_end - 64, job.window_end + longint'(delay)) == offered) break;
      offered = offers_between(job.window_end - 64, job.window_end + longint'(delay));
    end while (1);
    other_delay = ks_expiry_bound(job.code_slot, timeout, env.build.ports, env.build.slots, 0,
                                  offers_between(job.end_cycle[other] - 64, job.end_cycle[other] + 256), 0,
                                  KS_EB_DELAY_MAX);
    close_delay = job.end_cycle[other] != 0 &&
                  job.end_cycle[other] + longint'(other_delay) < job.transfer_cycle[replica] + longint'(timeout) ? 0 : 7;
    for (int which = 0; which < 6; which++)
      bounds[which] = ks_expiry_bound(job.code_slot, timeout, env.build.ports, env.build.slots, alone, offered, close_delay, which);
  endfunction

  // Packet ends swept from below the bound up to which a packet is delivered to above the one
  // after which a timed-out packet is counted as dropped, one job alone in the block at a time.
  task expiry_window_test();
    int timeouts[2] = '{256, 258};
    string regions[3] = '{"delivered", "either outcome", "timed out"};
    string counting[3] = '{"not counted", "counted or not", "counted"};
    int tally[2][3][2];
    int drained[2][3][2];
    int point = 0;
    int timeouts_read;
    int dropped_read;
    bit [31:0] value;
    env.bring_up(0, 1);
    start_watching();
    judge = new(sb, flash);
    sb.judge = judge;
    flash.balance_ports = 1;
    flash.quiet_ends = 1;

    // The other packet must start at once, because the back end holds a packet that might not end
    // clear of the window, and a TIMEOUT of 256 leaves it little time.
    flash.transfer_delay_min = 10;
    flash.transfer_delay_max = 16;

    foreach (timeouts[t]) begin
      int timeout = timeouts[t];
      int code_slot = sb.code_slot[1];
      int first = ks_expiry_bound(code_slot, timeout, env.build.ports, env.build.slots, 1, 0, 0, KS_EB_DELIVERED) - 8;
      int last = ks_expiry_bound(code_slot, timeout, env.build.ports, env.build.slots, 1, 0, 0, KS_EB_COUNTED) + 8;
      int latest_delivered = -1;
      int earliest_expired = -1;
      int latest_kept = -1;
      int earliest_drained = -1;
      fw.set_register(R_TIMEOUT, timeout);
      tally[t] = '{default: 0};
      drained[t] = '{default: 0};

      for (int offset = first; offset <= last; offset++) begin
        ks_job job = env.new_job(point % env.build.tags, 1);
        int replica = point % 2;
        int die_index;
        int ended;
        int region;
        int counted_region;
        int outcome;
        int timeouts_before;
        int dropped_before;
        int bounds[6];
        bit alone;
        int offered;
        int close_delay;
        point++;
        take_dies(job);
        die_index = job.channel[replica] * 8 + job.die[replica];
        job.plan[0][replica] = PLAN_WINDOW;
        job.window_replica = replica;
        job.window_offset = offset;
        fw.read_counter(R_TIMEOUTS, timeouts_before);
        fw.read_counter(R_DROPPED_PACKETS, dropped_before);
        fw.submit_one(job);
        env.wait_done();
        if (!job.completed || job.window_end == 0 || !job.settled[replica]) begin
          tb_error($sformatf("TIMEOUT %0d, packet end placed %0d cycles after the transfer: %s not settled",
                             timeout, offset, job.name()));
          continue;
        end
        if (job.outcome[1-replica] != OUT_DELIVERED) begin
          tb_error($sformatf("%s: the packet of replica %0d was not delivered", job.name(), 1 - replica));
          continue;
        end

        ended = int'(job.window_end - job.transfer_cycle[replica]);
        outcome = job.outcome[replica];
        window_bounds(job, timeout, bounds, alone, offered, close_delay);
        region = ended <= bounds[KS_EB_DELIVERED] ? 0 : ended > bounds[KS_EB_TIMED_OUT] ? 2 : 1;
        tally[t][region][outcome == OUT_TIMEOUT]++;
        if (region == 0 && outcome != OUT_DELIVERED)
          tb_error($sformatf("%s: packet of replica %0d ended %0d cycles after its transfer, up to %0d it must be delivered, and timed out",
                             job.name(), replica, ended, bounds[KS_EB_DELIVERED]));
        if (region == 2 && outcome != OUT_TIMEOUT)
          tb_error($sformatf("%s: packet of replica %0d ended %0d cycles after its transfer, after %0d it must time out, and was delivered",
                             job.name(), replica, ended, bounds[KS_EB_TIMED_OUT]));
        if (outcome == OUT_DELIVERED && ended > latest_delivered) latest_delivered = ended;
        if (outcome == OUT_TIMEOUT && (earliest_expired < 0 || ended < earliest_expired)) earliest_expired = ended;
        if (region == 1) sb.hit(pick(outcome == OUT_TIMEOUT, "packet end in the window, timed out", "packet end in the window, delivered"));
        else sb.hit(pick(region == 0, "packet end before the expiry window", "packet end after the expiry window"));

        // TIMEOUTS follows the completion, and DROPPED_PACKETS the rule for a timed-out packet
        fw.read_counter(R_TIMEOUTS, timeouts_read);
        fw.read_counter(R_DROPPED_PACKETS, dropped_read);
        timeouts_read -= timeouts_before;
        dropped_read -= dropped_before;
        counted_region = ended <= bounds[KS_EB_NOT_COUNTED] ? 0 : ended > bounds[KS_EB_COUNTED] ? 2 : 1;
        if (timeouts_read != (outcome == OUT_TIMEOUT))
          tb_error($sformatf("%s: TIMEOUTS rose by %0d, the completion says replica %0d %s", job.name(), timeouts_read,
                             replica, pick(outcome == OUT_TIMEOUT, "timed out", "was delivered")));
        if (outcome == OUT_DELIVERED && dropped_read != 0)
          tb_error($sformatf("%s: DROPPED_PACKETS rose by %0d with both packets delivered", job.name(), dropped_read));
        else if (outcome == OUT_TIMEOUT && counted_region == 0 && dropped_read != 0)
          tb_error($sformatf("%s: DROPPED_PACKETS rose by %0d, the last beat came %0d cycles after the transfer, up to %0d it must not count",
                             job.name(), dropped_read, ended, bounds[KS_EB_NOT_COUNTED]));
        else if (outcome == OUT_TIMEOUT && counted_region == 2 && dropped_read != 1)
          tb_error($sformatf("%s: DROPPED_PACKETS rose by %0d, the last beat came %0d cycles after the transfer, after %0d it must count once",
                             job.name(), dropped_read, ended, bounds[KS_EB_COUNTED]));
        else if (dropped_read < 0 || dropped_read > 1)
          tb_error($sformatf("%s: DROPPED_PACKETS rose by %0d after one expiry", job.name(), dropped_read));
        else begin
          flash.dropped_expected += dropped_read;
          if (outcome == OUT_TIMEOUT) begin
            drained[t][counted_region][dropped_read]++;
            if (dropped_read == 0 && ended > latest_kept) latest_kept = ended;
            if (dropped_read != 0 && (earliest_drained < 0 || ended < earliest_drained)) earliest_drained = ended;
            sb.hit(pick(dropped_read != 0, "expired with the last beat drained", "expired after the last beat"));
          end
        end

        fw.read_ok(R_BLOCKED_DIES, value);
        if (outcome == OUT_TIMEOUT) begin
          if (value != 1 && cycle < job.transfer_cycle[replica] + 5 * longint'(timeout))
            tb_error($sformatf("%s: BLOCKED_DIES %0d within 5 TIMEOUT of the expired transfer", job.name(), value));
          fw.write_ok(R_DIE_UNBLOCK, die_index);
          flash.unblock(die_index);
          repeat (16) @(posedge env.vif.clk);
          fw.expect_reg(R_BLOCKED_DIES, 0, "BLOCKED_DIES after DIE_UNBLOCK");
        end else if (value != 0) begin
          tb_error($sformatf("%s: BLOCKED_DIES %0d after a delivered replica", job.name(), value));
        end
        $display("expiry window: TIMEOUT %0d, replica %s placed at %0d, ended %0d cycles after its transfer (%s, %s), %s%s, bounds %0d %0d %0d %0d, %s, %0d responses, close delay %0d",
                 timeout, pick(replica, "B", "A"), offset, ended, regions[region], counting[counted_region],
                 pick(outcome == OUT_TIMEOUT, "timed out", "delivered"),
                 pick(outcome == OUT_TIMEOUT, pick(dropped_read != 0, ", last beat drained", ", nothing drained"), ""),
                 bounds[KS_EB_DELIVERED], bounds[KS_EB_TIMED_OUT], bounds[KS_EB_NOT_COUNTED], bounds[KS_EB_COUNTED],
                 pick(alone, "alone on its port", "behind another packet"), offered, close_delay);
      end

      $display("expiry window: TIMEOUT %0d, swept %0d to %0d cycles, delivered %0d, %0d and %0d, timed out %0d, %0d and %0d where the rule gives delivered, either and timed out",
               timeout, first, last, tally[t][0][0], tally[t][1][0], tally[t][2][0], tally[t][0][1], tally[t][1][1],
               tally[t][2][1]);
      $display("expiry window: TIMEOUT %0d, timed out and not dropped %0d, %0d and %0d, dropped %0d, %0d and %0d where the rule gives not counted, either and counted",
               timeout, drained[t][0][0], drained[t][1][0], drained[t][2][0], drained[t][0][1], drained[t][1][1],
               drained[t][2][1]);
      $display("expiry window: TIMEOUT %0d, latest end delivered %0d, earliest end timed out %0d, latest timed out and not dropped %0d, earliest dropped %0d",
               timeout, latest_delivered, earliest_expired, latest_kept, earliest_drained);
      if (tally[t][1][0] == 0 || tally[t][1][1] == 0)
        $display("expiry window: TIMEOUT %0d, every point inside the window fell on one side (%s)", timeout,
                 pick(tally[t][1][0] == 0, "timed out", "delivered"));
    end
    flash.balance_ports = 0;
    flash.quiet_ends = 0;
    flash.set_quiet();
    require({"packet end placed against the expiry", "packet end before the expiry window",
             "packet end after the expiry window", "replica outcome OUT_TIMEOUT", "replica outcome OUT_DELIVERED",
             "expired with the last beat drained", "status 0", "status 1"});
    env.check_counters();
  endtask

  // Packet ends against the expiry with a flash response offered in every cycle. A round has one
  // job for each port, with one replica transferred and the other failing its sense, so that each
  // port carries one packet, alone on it, and the last beats of all ports are taken in one cycle.
  // The earliest transfer of a round sets that cycle on the delivered side of the window and the
  // latest on the timed-out side.
  task expiry_flood_test();
    int timeout = 256;
    int code_slot;
    int delivered;
    int timed_out;
    int fastest;
    env.bring_up(0, 1);
    start_watching();
    judge = new(sb, flash);
    sb.judge = judge;
    flash.balance_ports = 1;
    flash.sense_delay_min = 30;
    flash.sense_delay_max = 30;
    flash.transfer_delay_min = 10;
    flash.transfer_delay_max = 16;
    fw.set_register(R_TIMEOUT, timeout);
    code_slot = sb.code_slot[1];
    delivered = ks_expiry_bound(code_slot, timeout, env.build.ports, env.build.slots, 1, 1, 0, KS_EB_DELIVERED);
    timed_out = ks_expiry_bound(code_slot, timeout, env.build.ports, env.build.slots, 1, 1, 0, KS_EB_TIMED_OUT);
    fastest = ks_expiry_bound(code_slot, timeout, env.build.ports, env.build.slots, 1, 1, 0, KS_EB_DELAY_MIN);
    flood_tally = '{default: 0};
    flash.watch_ready = 1;

    for (int k = 0; k < 4; k++) flood_round(timeout, delivered - k, 0);
    for (int k = 0; k < 4; k++) flood_round(timeout, timed_out + 1 + k, 1);
    flood_round(timeout, timeout - fastest, 0);
    flood_round(timeout, timeout + 8, 1);

    $display("expiry flood: TIMEOUT %0d, delivered up to %0d, timed out after %0d, delivered %0d, %0d and %0d, timed out %0d, %0d and %0d where the rule gives delivered, either and timed out, %0d responses dropped",
             timeout, delivered, timed_out, flood_tally[0][0], flood_tally[1][0], flood_tally[2][0], flood_tally[0][1],
             flood_tally[1][1], flood_tally[2][1], flash.flood_taken);
    flash.watch_ready = 0;
    flash.flood_jobs.delete();
    flash.balance_ports = 0;
    flash.set_quiet();
    require({"flood response of an unknown tag", "flood response of a tag in flight", "flood response OK to a transfer",
             "flood response FAIL to an expired transfer", "flood packet end before the expiry window",
             "flood packet end after the expiry window", "flood o_fresp_ready low for a packet end",
             "replica outcome OUT_TIMEOUT", "replica outcome OUT_DELIVERED",
             "replica outcome OUT_SENSE_FAIL", "status 1", "status 3"});
    env.check_counters();
  endtask

  // One round, its last beats taken offset cycles after the earliest transfer, or after the latest
  // if from_latest is set. The flood starts before the jobs and ends once every end has counted
  // and every job has completed.
  task flood_round(int timeout, int offset, bit from_latest);
    int ports = env.build.ports;
    int slots = env.build.slots;
    int close_delay = 7 + 8 * (ports - 1);
    ks_job jobs[$];
    int delays[$];
    longint unsigned first = '1;
    longint unsigned last = 0;
    longint unsigned target;
    longint unsigned start;
    longint unsigned lows[$];
    bit done;
    int flood_before;
    int late_before;
    int timeouts_before;
    int dropped_before;
    int late_read;
    int timeouts_read;
    int dropped_read;
    int expired = 0;
    int dropped_least = 0;
    int dropped_most = 0;
    string low_text = "";
    bit [31:0] value;

    // every port quiet for 256 cycles, so each packet is alone on its port
    wait_until(stream_end + 257);
    foreach (flash.ready_low[i])
      tb_error($sformatf("o_fresp_ready low at cycle %0d with no packet end pending", flash.ready_low[i]));
    flash.ready_low.delete();
    fw.read_counter(R_LATE_RESPONSES, late_before);
    fw.read_counter(R_TIMEOUTS, timeouts_before);
    fw.read_counter(R_DROPPED_PACKETS, dropped_before);

    for (int p = 0; p < ports; p++) begin
      ks_job job = env.new_job((flood_rounds * ports + p) % env.build.tags, 1);
      int replica = (flood_rounds + p) % 2;
      take_dies(job);
      job.plan[0][replica] = PLAN_WINDOW;
      job.plan[0][1-replica] = PLAN_SENSE_FAIL;
      job.window_replica = replica;
      job.window_offset = 1 << 30;
      jobs.push_back(job);
    end
    flood_rounds++;
    flash.flood_jobs = jobs;
    flood_before = flash.flood_taken;
    flash.flood = 1;
    repeat (64) @(posedge env.vif.clk);
    fw.submit(jobs);

    // the transfers, then the cycle of the last beats
    start = cycle;
    do begin
      @(posedge env.vif.clk);
      done = 1;
      foreach (jobs[i]) done &= jobs[i].transfer_cycle[jobs[i].window_replica] != 0;
    end while (!done && cycle - start < 4000);
    if (!done) begin
      tb_error($sformatf("expiry flood: %0d jobs submitted, not every transfer issued after %0d cycles", ports,
                         cycle - start));
      env.finish();
    end
    foreach (jobs[i]) begin
      longint unsigned issued = jobs[i].transfer_cycle[jobs[i].window_replica];
      if (issued < first) first = issued;
      if (issued > last) last = issued;
    end
    target = (from_latest ? last : first) + longint'(offset);

    // a packet streams its other beats from 16 cycles after its transfer, one a cycle
    if (target < last + 100 || target < cycle + 2) begin
      tb_error($sformatf("expiry flood: transfers %0d cycles apart leave no room for the packets before cycle %0d",
                         last - first, target));
      env.finish();
    end
    foreach (jobs[i]) jobs[i].window_offset = int'(target - jobs[i].transfer_cycle[jobs[i].window_replica]);
    foreach (jobs[i])
      delays.push_back(ks_expiry_bound(jobs[i].code_slot, timeout, ports, slots, 1, 1, 0, KS_EB_DELAY_MAX));

    do begin
      @(posedge env.vif.clk);
      done = cycle > target + longint'(delays[0]) + 64;
      foreach (jobs[i]) done &= jobs[i].completed && jobs[i].window_end != 0;
    end while (!done && cycle - start < 20000);
    flash.flood = 0;
    if (!done) begin
      tb_error($sformatf("expiry flood: jobs still outstanding or packets not ended %0d cycles after the submission",
                         cycle - start));
      env.finish();
    end
    while (flash.resp_driving) @(posedge env.vif.clk);
    repeat (16) @(posedge env.vif.clk);
    lows = flash.ready_low;
    flash.ready_low.delete();

    foreach (jobs[i]) begin
      ks_job job = jobs[i];
      int replica = job.window_replica;
      int ended = int'(job.window_end - job.transfer_cycle[replica]);
      int outcome = job.outcome[replica];
      int bounds[6];
      int region;
      int offered;
      bit alone = 1;
      foreach (port_ends[job.window_port][k])
        if (port_ends[job.window_port][k] < job.window_start && port_ends[job.window_port][k] + 256 >= job.window_start)
          alone = 0;
      for (int which = 0; which < 6; which++)
        bounds[which] = ks_expiry_bound(job.code_slot, timeout, ports, slots, alone, 1, close_delay, which);
      delays[i] = ks_expiry_bound(job.code_slot, timeout, ports, slots, alone, 1, 0, KS_EB_DELAY_MAX);
      offered = offers_between(job.window_end - 64, job.window_end + longint'(delays[i]));
      if (offered != delays[i] + 65)
        tb_error($sformatf("%s: a response offered in %0d of the %0d cycles from 64 before the last beat to %0d after it",
                           job.name(), offered, delays[i] + 65, delays[i]));

      region = ended <= bounds[KS_EB_DELIVERED] ? 0 : ended > bounds[KS_EB_TIMED_OUT] ? 2 : 1;
      flood_tally[region][outcome == OUT_TIMEOUT]++;
      if (region == 0 && outcome != OUT_DELIVERED)
        tb_error($sformatf("%s: packet of replica %0d ended %0d cycles after its transfer, up to %0d it must be delivered, and timed out",
                           job.name(), replica, ended, bounds[KS_EB_DELIVERED]));
      if (region == 2 && outcome != OUT_TIMEOUT)
        tb_error($sformatf("%s: packet of replica %0d ended %0d cycles after its transfer, after %0d it must time out, and was delivered",
                           job.name(), replica, ended, bounds[KS_EB_TIMED_OUT]));
      if (region != 1) sb.hit(pick(region == 0, "flood packet end before the expiry window", "flood packet end after the expiry window"));
      if (outcome == OUT_TIMEOUT) begin
        expired++;
        dropped_least += ended > bounds[KS_EB_COUNTED];
        dropped_most += ended > bounds[KS_EB_NOT_COUNTED];
      end
      $display("expiry flood: replica %s on port %0d ended %0d cycles after its transfer, %s, %s, bounds %0d %0d %0d %0d",
               pick(replica, "B", "A"), job.window_port, ended, pick(outcome == OUT_TIMEOUT, "timed out", "delivered"),
               pick(alone, "alone on its port", "behind another packet"), bounds[KS_EB_DELIVERED],
               bounds[KS_EB_TIMED_OUT], bounds[KS_EB_NOT_COUNTED], bounds[KS_EB_COUNTED]);
    end
    check_ready_low(jobs, delays, lows, target);

    // every dropped response counted, TIMEOUTS as the completions say, DROPPED_PACKETS within the rule
    fw.read_counter(R_LATE_RESPONSES, late_read);
    fw.read_counter(R_TIMEOUTS, timeouts_read);
    fw.read_counter(R_DROPPED_PACKETS, dropped_read);
    late_read -= late_before;
    timeouts_read -= timeouts_before;
    dropped_read -= dropped_before;
    if (late_read != flash.flood_taken - flood_before)
      tb_error($sformatf("expiry flood: LATE_RESPONSES rose by %0d, %0d responses that match no request were taken",
                         late_read, flash.flood_taken - flood_before));
    if (timeouts_read != expired)
      tb_error($sformatf("expiry flood: TIMEOUTS rose by %0d, the completions give %0d", timeouts_read, expired));
    if (dropped_read < dropped_least || dropped_read > dropped_most)
      tb_error($sformatf("expiry flood: DROPPED_PACKETS rose by %0d, the rule gives %0d to %0d", dropped_read,
                         dropped_least, dropped_most));
    flash.dropped_expected += dropped_read;

    fw.read_ok(R_BLOCKED_DIES, value);
    if (value != expired && cycle < first + 5 * longint'(timeout))
      tb_error($sformatf("expiry flood: BLOCKED_DIES %0d with %0d transfers expired", value, expired));
    foreach (jobs[i])
      if (jobs[i].outcome[jobs[i].window_replica] == OUT_TIMEOUT) begin
        int die_index = jobs[i].channel[jobs[i].window_replica] * 8 + jobs[i].die[jobs[i].window_replica];
        fw.write_ok(R_DIE_UNBLOCK, die_index);
        flash.unblock(die_index);
      end
    repeat (16) @(posedge env.vif.clk);
    fw.expect_reg(R_BLOCKED_DIES, 0, "BLOCKED_DIES after DIE_UNBLOCK");
    foreach (lows[k]) low_text = {low_text, $sformatf(" %0d", longint'(lows[k]) - longint'(target))};
    $display("expiry flood: last beats at %0d cycles after the %s transfer, transfers %0d cycles apart, %0d responses dropped, %0d timed out, %0d packets dropped, o_fresp_ready low%s cycles after the last beats",
             offset, pick(from_latest, "latest", "earliest"), last - first, late_read, expired, dropped_read,
             pick(lows.size() == 0, " in no", low_text));
  endtask

  // Each cycle with o_fresp_ready low must take the end of a packet of the round, after its last
  // beat and within its D_max, one end a cycle. A response is offered in every cycle, so the end
  // of each delivered packet is taken in such a cycle. With at most four packets every assignment
  // is tried.
  function void check_ready_low(ks_job jobs[$], int delays[$], longint unsigned lows[$], longint unsigned target);
    int count = jobs.size();
    int needed = 0;
    int codes = 1;
    bit found = 0;
    string seen = "";
    foreach (lows[k]) seen = {seen, $sformatf(" %0d", longint'(lows[k]) - longint'(target))};
    foreach (jobs[i]) needed += jobs[i].outcome[jobs[i].window_replica] == OUT_DELIVERED;
    if (lows.size() > count || lows.size() < needed) begin
      tb_error($sformatf("expiry flood: o_fresp_ready low in %0d cycles for %0d packet ends, %0d delivered (cycles from the last beats:%s)",
                         lows.size(), count, needed, seen));
      return;
    end
    repeat (lows.size()) codes *= count;
    for (int code = 0; code < codes && !found; code++) begin
      int rest = code;
      bit used[$];
      bit fits = 1;
      repeat (count) used.push_back(0);
      foreach (lows[k]) begin
        int i = rest % count;
        rest /= count;
        if (used[i] || lows[k] <= jobs[i].window_end || lows[k] > jobs[i].window_end + longint'(delays[i])) fits = 0;
        used[i] = 1;
      end
      foreach (jobs[i]) if (jobs[i].outcome[jobs[i].window_replica] == OUT_DELIVERED && !used[i]) fits = 0;
      found = fits;
    end
    if (!found)
      tb_error($sformatf("expiry flood: o_fresp_ready low in cycles%s from the last beats, which the ends of the round's packets do not account for",
                         seen));
    else
      sb.hit("flood o_fresp_ready low for a packet end");
  endfunction

  // A CAL_FRAME_THRESHOLD write swept over the add of the frame that takes the frames since the
  // last derivation from 0 to 1. Raised from 1 to 2, the frame reaches only the old value, so one
  // derivation or none may start. Lowered from 2 to 1, exactly one must start.
  task threshold_edge_test();
    int limits[2][2] = '{'{1, 2}, '{2, 1}};
    string names[2] = '{"raised", "lowered"};
    int low;
    int high;
    int tag = 2;
    int meeting = -1;
    bit seen;
    bit delivered;
    longint unsigned anchor;
    ks_job job;
    order_bring_up();
    set_min_count(32'hFFFF_FFFF);
    set_enable(1);
    fw.csr_delay_max = 0;

    // when the fixed frame is added, from the end of its packets
    clear_counts();
    job = fixed_class_job(1);
    submit_anchor(job, "timed frame", anchor, delivered);
    if (!delivered) return;
    poll_change(R_CAL_FRAMES, 32'hFFFF_FFFF, 0, anchor, 20000, low, high, seen);
    env.wait_done();
    if (!seen || !job.calibrated) begin
      tb_error("the timed frame was not counted");
      return;
    end
    check_counts("after the timed frame");
    $display("order: the fixed frame is added between %0d and %0d cycles after its packets end", low, high);

    foreach (limits[variant]) begin
      int old_limit = limits[variant][0];
      int new_limit = limits[variant][1];
      int outcomes[2] = '{0, 0};
      int last_none = -1000;
      int first_one = 1 << 30;
      string flip = "";
      int previous_started = -1;
      int previous_accepted = 0;
      bit met = 0;
      string previous_window = "";
      for (int offset = low - 12; offset <= high + 6; offset++) begin
        string when = $sformatf("CAL_FRAME_THRESHOLD %s from %0d to %0d, placed %0d cycles after the packets ended",
                                names[variant], old_limit, new_limit, offset);
        int accepted;
        int answered;
        int irqs;
        int derivations;

        // the frames since the last derivation are 0 before the frame
        clear_counts();
        set_frame_threshold(old_limit);
        void'(ks_reg_set(KS_REG_CAL_FRAME_THRESHOLD, 0));
        irqs = fw.irq_seen[4];
        job = fixed_class_job(tag);
        tag = tag % 30 + 2;
        submit_anchor(job, when, anchor, delivered);
        if (!delivered) return;
        write_window(anchor, offset, R_CAL_FRAME_THRESHOLD, new_limit, accepted, answered);
        env.wait_done();
        if (!job.calibrated) tb_error($sformatf("%s: %s claimed and corrected, but not CALIBRATED", when, job.name()));
        wait_quiet(irqs, when, derivations);
        if (derivations > 1) begin
          tb_error($sformatf("%s: %0d derivations from one frame", when, derivations));
          return;
        end

        // the count of 1 reaching the new limit must start one, and reaching neither none
        if (new_limit <= 1 && derivations == 0)
          tb_error($sformatf("%s: no derivation, but the frame count of 1 reaches the new threshold %0d", when, new_limit));
        if (old_limit > 1 && new_limit > 1 && derivations == 1)
          tb_error($sformatf("%s: a derivation, but the count of 1 reaches neither threshold", when));
        if (old_limit <= 1 && new_limit > 1) begin
          if (answered < low - jitter && derivations == 1)
            tb_error($sformatf("%s: write answered at %0d, before the frame was added, and a derivation started", when, answered));
          if (accepted > high + jitter && derivations == 0)
            tb_error($sformatf("%s: write accepted at %0d, after the frame was added, and no derivation started", when, accepted));
        end

        // the model follows the outcome read
        if (derivations == 1) begin
          if (!ks_cal_derive_start()) tb_error($sformatf("%s: the model still has a derivation busy", when));
          void'(ks_cal_derive_take());
          void'(ks_reg_set(KS_REG_CAL_FRAME_THRESHOLD, new_limit));
          if (accepted < first_one) first_one = accepted;
          sb.hit($sformatf("cal threshold %s with a derivation", names[variant]));
        end else begin
          if (ks_cal_threshold_write(new_limit)) begin
            void'(ks_cal_derive_take());
            void'(ks_cal_derive_end());
          end
          if (answered > last_none) last_none = answered;
          sb.hit($sformatf("cal threshold %s without a derivation", names[variant]));
        end
        outcomes[derivations]++;
        if (previous_started == 0 && derivations == 1) begin
          flip = $sformatf("no derivation with the write %s, one with the write %s", previous_window,
                           window_text(accepted, answered));
          meeting = previous_accepted;
        end
        if (variant == 1 && accepted == meeting) met = 1;
        previous_started = derivations;
        previous_accepted = accepted;
        previous_window = window_text(accepted, answered);
        $display("order: %s, write %s, %0d derivation%s", when, window_text(accepted, answered), derivations,
                 pick(derivations == 1, "", "s"));
        check_counts(when);
        check_tables(when);
      end
      $display("order: CAL_FRAME_THRESHOLD %s, %0d points without a derivation, %0d with one", names[variant], outcomes[0],
               outcomes[1]);
      if (flip != "")
        $display("order: CAL_FRAME_THRESHOLD %s, the add lies between consecutive points: %s (frame added between %0d and %0d)",
                 names[variant], flip, low, high);
      else if (new_limit > 1)
        $display("order: CAL_FRAME_THRESHOLD %s, every point fell on one side", names[variant]);
      if (new_limit <= 1 && met)
        $display("order: CAL_FRAME_THRESHOLD %s, exactly one derivation also with the write accepted at %0d, the last write of the raised sweep in force at the add",
                 names[variant], meeting);
    end
    require({"cal threshold raised with a derivation", "cal threshold raised without a derivation",
             "cal threshold lowered with a derivation"});
    env.check_counters();
  endtask

  // A DERIVE write swept over the add of the frame that takes the frames since the last derivation
  // to a threshold of 2. Exactly one derivation must start. The frame is in its counts with the
  // frames since at 0 after it, or, with the write ahead of the add, the frames since are 1 and the
  // frame is counted while the derivation waits or held until it ends.
  task derive_start_edge_test();
    int low;
    int high;
    int tag = 2;
    int outcomes[3] = '{0, 0, 0};
    string kinds[3] = '{"frame before the start", "frame counted while waiting", "frame held"};
    int previous_kind = -1;
    string previous_window = "";
    string flip = "";
    bit seen;
    bit delivered;
    bit [31:0] value;
    bit [31:0] frames;
    longint unsigned anchor;
    ks_job job;
    order_bring_up();
    set_min_count(1500);
    set_scale(9);
    set_enable(1);
    fw.csr_delay_max = 0;

    // when the frame that reaches the threshold is added
    clear_counts();
    set_frame_threshold(2);
    run_alone(class_job(20, 9000));
    check_counts("one frame below the threshold");
    fw.read_ok(R_CAL_FRAMES, frames);
    job = fixed_class_job(1);
    begin
      int irqs = fw.irq_seen[4];
      int reached = cal.threshold_reached;
      int derivations;
      submit_anchor(job, "timed frame", anchor, delivered);
      if (!delivered) return;
      poll_change(R_CAL_FRAMES, 32'hFFFF_FFFF, frames, anchor, 20000, low, high, seen);
      env.wait_done();
      if (!seen || !job.calibrated) begin
        tb_error("the timed frame was not counted");
        return;
      end
      if (cal.threshold_reached != reached + 1) tb_error("the model does not reach the threshold with the timed frame");
      void'(ks_cal_derive_take());
      wait_quiet(irqs, "timed frame", derivations);
      if (derivations != 1) tb_error($sformatf("%0d derivations from the timed frame at the threshold", derivations));
      check_counts("after the timed frame");
      check_tables("after the timed frame");
      fw.set_llr_class(5, reset_table);
      fw.set_llr_class(6, reset_table);
    end
    $display("order: the frame that reaches the threshold is added between %0d and %0d cycles after its packets end",
             low, high);

    // The sweep starts 24 cycles before the earliest add, so that it also reaches writes whose
    // derivation holds the frame. With 12 cycles the small build reached none.
    cal.defer_counts = 1;
    for (int offset = low - 24; offset <= high + 6; offset++) begin
      string when = $sformatf("DERIVE placed %0d cycles after the packets ended", offset);
      int accepted;
      int answered;
      int irqs;
      int derivations;
      int kind;
      bit derived;
      int earlier[32][8];

      clear_counts();
      cal.defer_counts = 0;
      run_alone(class_job(20 + tag % 10, 9000));
      cal.defer_counts = 1;
      save_tables(earlier);
      irqs = fw.irq_seen[4];
      job = fixed_class_job(tag);
      tag = tag % 18 + 2;
      submit_anchor(job, when, anchor, delivered);
      if (!delivered) break;
      write_window(anchor, offset, R_CAL_CTRL, CAL_DERIVE | CAL_ENABLE, accepted, answered);
      env.wait_done();
      if (!job.calibrated || cal.deferred.size() != 1) begin
        tb_error($sformatf("%s: %s claimed and corrected, but not CALIBRATED", when, job.name()));
        break;
      end
      void'(cal.deferred.pop_front());
      wait_quiet(irqs, when, derivations);
      if (derivations != 1) tb_error($sformatf("%s: %0d derivations, exactly one must start", when, derivations));

      // with the frame the classes pass CAL_MIN_COUNT, without it they do not
      fw.write_ok(R_LLR_READ_SELECT, 5);
      fw.read_ok(R_LLR_READ0, value);
      derived = value != table_word(5, 0);
      fw.read_ok(R_CAL_STATUS, value);
      if (value[31:16] > 1) begin
        tb_error($sformatf("%s: CAL_STATUS %h, %0d frames since the last derivation", when, value, value[31:16]));
        break;
      end
      kind = value[31:16] == 0 ? 0 : derived ? 1 : 2;
      if (value[31:16] == 0 && !derived)
        tb_error($sformatf("%s: frames since the last derivation 0, but the derivation left the frame out", when));
      if (answered < low - jitter && kind == 0)
        tb_error($sformatf("%s: write answered at %0d, before the frame was added, and the frame came before the start", when,
                           answered));
      if (accepted > high + jitter && kind != 0)
        tb_error($sformatf("%s: write accepted at %0d, after the frame was added, and the frame came after the start", when,
                           accepted));
      outcomes[kind]++;
      sb.hit($sformatf("cal derive with the %s", kinds[kind]));
      if (previous_kind > 0 && kind == 0)
        flip = $sformatf("the frame after the start with the write %s, before it with the write %s", previous_window,
                         window_text(accepted, answered));
      previous_kind = kind;
      previous_window = window_text(accepted, answered);

      // the model in the order read
      case (kind)
        0: begin
          void'(ks_reg_set(KS_REG_CAL_FRAME_THRESHOLD, 2));
          cal.count(job);
          if (!ks_cal_busy()) tb_error($sformatf("%s: the frame does not reach the threshold in the model", when));
          void'(ks_cal_derive_take());
        end
        1: begin
          void'(ks_cal_derive_start());
          cal.count(job);
          void'(ks_cal_derive_take());
        end
        default: begin
          void'(ks_cal_derive_start());
          void'(ks_cal_derive_take());
          cal.count(job);
        end
      endcase
      $display("order: %s, write %s, one derivation, %s", when, window_text(accepted, answered), kinds[kind]);
      check_counts(when);
      check_tables(when);
      if (derived) begin
        fw.set_llr_class(5, reset_table);
        fw.set_llr_class(6, reset_table);
      end
    end
    cal.defer_counts = 0;
    $display("order: DERIVE over the add, %0d points with the frame before the start, %0d counted while waiting, %0d held",
             outcomes[0], outcomes[1], outcomes[2]);
    if (flip != "") $display("order: DERIVE over the add, the add lies between consecutive points: %s (frame added between %0d and %0d)",
                             flip, low, high);
    if (outcomes[0] == 0 || outcomes[1] + outcomes[2] == 0)
      $display("order: DERIVE over the add, every point fell on one side");
    require({"cal derive with the frame before the start", "cal derive with the frame held"});
    env.check_counters();
  endtask

  // A DERIVE write swept over the end of a derivation (swap and CALIBRATION event). With no
  // threshold it starts one more derivation or none. With a frame counted while the first waited
  // and a threshold of 1, exactly one more starts.
  task derive_end_edge_test();
    string names[2] = '{"no threshold", "threshold reached"};
    int meeting = -1;
    longint unsigned anchor;
    int low;
    int high;
    int end_irq = 0;
    bit seen;
    order_bring_up();
    set_min_count(32'hFFFF_FFFF);
    set_enable(1);
    run_alone(class_job(1, 9000));
    fw.csr_delay_max = 0;

    // the end of a derivation started by DERIVE, from the write's response
    begin
      int accepted;
      int answered;
      int irqs = fw.irq_seen[4];
      int derivations;
      irq_rises.delete();
      write_window(cycle, 0, R_CAL_CTRL, CAL_DERIVE | CAL_ENABLE, accepted, answered);
      anchor = write_answered;
      void'(model_derive("timed derivation"));
      poll_change(R_CAL_STATUS, CAL_BUSY, CAL_BUSY, anchor, 20000, low, high, seen);
      wait_quiet(irqs, "timed derivation", derivations);
      if (!seen || derivations != 1) begin
        tb_error("the timed derivation was not seen to end");
        return;
      end
      foreach (irq_rises[i]) if (irq_rises[i] > anchor) begin
        end_irq = int'(irq_rises[i] - anchor);
        break;
      end
      check_status("after the timed derivation");
    end
    $display("order: a derivation ends between %0d and %0d cycles after the response of its DERIVE, o_irq rises at %0d",
             low, high, end_irq);

    foreach (names[variant]) begin
      int outcomes[3] = '{0, 0, 0};
      string flip = "";
      int previous = -1;
      int previous_accepted = 0;
      bit met = 0;
      string previous_window = "";
      for (int offset = low - 12; offset <= high + 6; offset++) begin
        string when = $sformatf("DERIVE at the end of a derivation, %s, placed %0d cycles after the first started", names[variant],
                                offset);
        int accepted;
        int answered;
        int irqs;
        int derivations;
        int rise = 0;
        irqs = fw.irq_seen[4];
        irq_rises.delete();
        if (variant == 0) begin
          write_window(cycle, 0, R_CAL_CTRL, CAL_DERIVE | CAL_ENABLE, accepted, answered);
          anchor = write_answered;
          void'(model_derive(when));
        end else begin
          start_waiting_derivation(when);
          run_alone(class_job(2 + outcomes[1] + outcomes[2], 9000));
          set_frame_threshold(1);
          write_window(cycle, 0, R_LLR_LOCK, 0, accepted, answered);
          anchor = write_answered;
          void'(ks_cal_derive_take());
        end
        write_window(anchor, offset, R_CAL_CTRL, CAL_DERIVE | CAL_ENABLE, accepted, answered);
        wait_quiet(irqs, when, derivations);
        foreach (irq_rises[i]) if (irq_rises[i] > anchor) begin
          rise = int'(irq_rises[i] - anchor);
          break;
        end
        if (derivations < 1 || derivations > 2) begin
          tb_error($sformatf("%s: %0d derivations", when, derivations));
          return;
        end
        if (variant == 1 && derivations != 2)
          tb_error($sformatf("%s: %0d derivations, the threshold reached by the end must start exactly one more", when,
                             derivations));
        if (variant == 0 && answered < low - jitter && derivations != 1)
          tb_error($sformatf("%s: write answered at %0d while the first was busy, and it started another", when, answered));
        if (variant == 0 && accepted > high + jitter && derivations != 2)
          tb_error($sformatf("%s: write accepted at %0d after the first ended, and it started none", when, accepted));

        // the model ends the first, then starts the second the way the block did
        cal.derivation_ends(irqs + 1);
        if (derivations == 2 && variant == 0) void'(model_derive(when));
        derivation_ends();
        outcomes[derivations]++;
        sb.hit($sformatf("cal derive at the end with %s gives %0d derivations", names[variant], derivations));
        if (previous == 1 && derivations == 2) begin
          flip = $sformatf("ignored with the write %s, another derivation with the write %s", previous_window,
                           window_text(accepted, answered));
          meeting = previous_accepted;
        end
        if (variant == 1 && accepted == meeting) met = 1;
        previous = derivations;
        previous_accepted = accepted;
        previous_window = window_text(accepted, answered);
        $display("order: %s, write %s, o_irq rose at %0d, %0d derivations", when, window_text(accepted, answered), rise,
                 derivations);
        if (variant == 1) begin
          set_frame_threshold(0);
          check_counts(when);
        end else begin
          check_status(when);
        end
      end
      $display("order: DERIVE at the end, %s, %0d points with one derivation, %0d with two", names[variant], outcomes[1],
               outcomes[2]);
      if (flip != "") $display("order: DERIVE at the end, %s, the end lies between consecutive points: %s", names[variant], flip);
      else if (variant == 0)
        $display("order: DERIVE at the end, %s, every point fell on one side", names[variant]);
      if (variant == 1 && met)
        $display("order: DERIVE at the end, %s, exactly one more derivation also with the write accepted at %0d, the last write of the first sweep ignored at the end",
                 names[variant], meeting);
    end
    check_counts("after the derivations");
    check_tables("after the derivations");
    require({"cal derive at the end with no threshold gives 1 derivations",
             "cal derive at the end with no threshold gives 2 derivations",
             "cal derive at the end with threshold reached gives 2 derivations"});
    env.check_counters();
  endtask

  // ENABLE cleared and set over the dispatch of a fixed frame. The claim uses ENABLE as it was
  // before the write, and from the write's response on the new value.
  task enable_edge_test();
    string names[2] = '{"cleared", "set"};
    int low;
    int high;
    int tag = 2;
    bit seen;
    bit delivered;
    longint unsigned anchor;
    ks_job job;
    order_bring_up();
    set_min_count(32'hFFFF_FFFF);
    set_enable(1);
    fw.csr_delay_max = 0;

    // the claim of the fixed frame, from the end of its packets
    job = fixed_class_job(1);
    submit_anchor(job, "timed frame", anchor, delivered);
    if (!delivered) return;
    poll_change(R_CAL_STATUS, CAL_CLAIMED, 0, anchor, 20000, low, high, seen);
    env.wait_done();
    if (!seen || !job.calibrated) begin
      tb_error("the timed frame was not claimed and counted");
      return;
    end
    check_counts("after the timed frame");
    $display("order: the fixed frame is dispatched between %0d and %0d cycles after its packets end", low, high);

    foreach (names[variant]) begin
      bit old_value = variant == 0;
      int outcomes[2] = '{0, 0};
      string flip = "";
      int previous = -1;
      string previous_window = "";
      for (int offset = low - 12; offset <= high + 6; offset++) begin
        string when = $sformatf("ENABLE %s, placed %0d cycles after the packets ended", names[variant], offset);
        int accepted;
        int answered;
        bit [31:0] status;
        bit [31:0] frames;
        bit [31:0] frames_after;
        bit claimed;
        set_enable(old_value);
        fw.read_ok(R_CAL_STATUS, status);
        if (status[1]) tb_error($sformatf("%s: a frame is still claimed before the job", when));
        fw.read_ok(R_CAL_FRAMES, frames);
        job = fixed_class_job(tag);
        tag = tag % 30 + 2;
        submit_anchor(job, when, anchor, delivered);
        if (!delivered) return;
        write_window(anchor, offset, R_CAL_CTRL, old_value ? 0 : CAL_ENABLE, accepted, answered);
        cal.enabled = !old_value;
        env.wait_done();
        claimed = job.calibrated;
        fw.read_ok(R_CAL_FRAMES, frames_after);
        if (frames_after != frames + claimed)
          tb_error($sformatf("%s: CAL_FRAMES from %0d to %0d, CALIBRATED %0d", when, frames, frames_after, claimed));
        if (answered < low - jitter && claimed == old_value)
          tb_error($sformatf("%s: write answered at %0d, before the dispatch, and the claim used the old value", when, answered));
        if (accepted > high + jitter && claimed != old_value)
          tb_error($sformatf("%s: write accepted at %0d, after the dispatch, and the claim used the new value", when, accepted));
        outcomes[claimed]++;
        sb.hit($sformatf("cal enable %s when %s", names[variant], pick(claimed, "claimed", "not claimed")));
        if (previous >= 0 && previous != old_value && claimed == old_value)
          flip = $sformatf("the new value with the write %s, the old one with the write %s", previous_window,
                           window_text(accepted, answered));
        previous = claimed;
        previous_window = window_text(accepted, answered);
        $display("order: %s, write %s, frame %s", when, window_text(accepted, answered), pick(claimed, "claimed", "not claimed"));
        check_counts(when);
      end
      $display("order: ENABLE %s, %0d points claimed, %0d not claimed", names[variant], outcomes[1], outcomes[0]);
      if (flip != "")
        $display("order: ENABLE %s, the dispatch lies between consecutive points: %s (dispatch between %0d and %0d)",
                 names[variant], flip, low, high);
      else if (outcomes[0] == 0 || outcomes[1] == 0)
        $display("order: ENABLE %s, every point fell on one side", names[variant]);
    end
    check_tables("after the sweeps");
    require({"cal enable cleared when claimed", "cal enable cleared when not claimed", "cal enable set when claimed",
             "cal enable set when not claimed"});
    env.check_counters();
  endtask
endclass
