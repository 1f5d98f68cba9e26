module ks_seq_dies
  import ks_pkg::*;
  import ks_seq_pkg::*;
#(
    parameter  int NUM_TAGS = 128,
    localparam int COUNT_W  = $clog2(NUM_TAGS + 1)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_wait_valid,
    input  die_wait_t             i_wait,
    output logic                  o_grant_valid,
    input  logic                  i_grant_ready,
    output die_grant_t            o_grant,
    input  logic       [DIES-1:0] i_release,
    input  logic       [DIES-1:0] i_blocked,
    output logic       [DIES-1:0] o_owned
);

  typedef struct packed {
    tag_t       tag;
    die_t       die_a;
    die_t       die_b;
    logic [1:0] need;
    logic [1:0] blocked;
    logic       first;
  } ring_entry_t;

  logic                                   arrival_valid;
  die_wait_t                              arrival;
  logic                                   ring_push;
  ring_entry_t                            ring_push_data;
  logic                                   ring_valid;
  logic                                   ring_pop;
  ring_entry_t                            ring_head;
  logic                                   grant_push;
  die_grant_t                             grant_push_data;
  logic                                   wait_ready;
  logic        [$clog2(NUM_TAGS + 1)-1:0] arrivals_count;
  logic                                   arrivals_full;
  logic                                   arrivals_empty;
  logic                                   ring_room;
  logic        [$clog2(NUM_TAGS + 1)-1:0] ring_count;
  logic                                   ring_full;
  logic                                   ring_empty;
  logic                                   grants_room;
  logic        [$clog2(NUM_TAGS + 1)-1:0] grants_count;
  logic                                   grants_full;
  logic                                   grants_empty;

  ring_entry_t                            eval_r;
  ring_entry_t                            eval_nxt;
  logic                                   eval_valid_r;
  logic                                   eval_valid_nxt;
  logic        [                     1:0] reserve_valid_r;
  logic        [                     1:0] reserve_valid_nxt;
  die_t                                   reserve_die_r     [2];
  die_t                                   reserve_die_nxt   [2];
  logic        [                DIES-1:0] owned_r;
  logic        [                DIES-1:0] owned_nxt;

  die_t                                   eval_die          [2];
  logic        [                     1:0] now_blocked;
  logic        [                     1:0] need;
  logic        [                     1:0] blocked_flags;
  logic        [                     1:0] available;
  logic                                   grant;
  logic                                   keep;
  logic                                   pass_now;
  logic                                   head_first;
  logic                                   first_in_ring_r;
  logic                                   first_in_ring_nxt;
  logic        [             COUNT_W-1:0] first_place_r;
  logic        [             COUNT_W-1:0] first_place_nxt;
  logic                                   seam_ok;
  logic                                   load_arrival;
  logic                                   load_ring;
  ring_entry_t                            updated;

  // arrivals
  ks_fifo #(
      .WIDTH($bits(die_wait_t)),
      .DEPTH(NUM_TAGS)
  ) arrivals (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_wait_valid),
      .o_push_ready(wait_ready),
      .i_push_data (i_wait),
      .o_pop_valid (arrival_valid),
      .i_pop_ready (load_arrival),
      .o_pop_data  (arrival),
      .o_count     (arrivals_count),
      .o_full      (arrivals_full),
      .o_empty     (arrivals_empty)
  );

  // circulating wait ring
  ks_fifo #(
      .WIDTH($bits(ring_entry_t)),
      .DEPTH(NUM_TAGS)
  ) ring (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(ring_push),
      .o_push_ready(ring_room),
      .i_push_data (ring_push_data),
      .o_pop_valid (ring_valid),
      .i_pop_ready (ring_pop),
      .o_pop_data  (ring_head),
      .o_count     (ring_count),
      .o_full      (ring_full),
      .o_empty     (ring_empty)
  );

  // evaluation of one waiting pass
  assign eval_die[0] = eval_r.die_a;
  assign eval_die[1] = eval_r.die_b;

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      logic reserved;
      reserved = (reserve_valid_r[0] && reserve_die_r[0] == eval_die[r])
          || (reserve_valid_r[1] && reserve_die_r[1] == eval_die[r]);
      now_blocked[r] = eval_r.need[r] && i_blocked[eval_die[r]];
      available[r] = !owned_r[eval_die[r]] && !i_blocked[eval_die[r]]
          && (eval_r.first || !reserved);
    end
  end

  assign need          = eval_r.need & ~now_blocked;
  assign blocked_flags = eval_r.blocked | now_blocked;
  assign grant         = eval_valid_r && (available | ~need) == 2'b11;
  assign keep          = eval_valid_r && !grant;

  always_comb begin
    updated         = eval_r;
    updated.need    = need;
    updated.blocked = blocked_flags;
  end

  // The ring keeps arrival order from its first-flagged entry on, so arrivals join only when the
  // oldest entry is next to circulate, which puts them behind the newest. When the oldest leaves,
  // the ring head inherits its flag in the same cycle, ahead of any arrival.
  assign pass_now       = eval_valid_r && eval_r.first && grant;
  assign head_first     = first_in_ring_r && first_place_r == '0;
  assign seam_ok        = !ring_valid || head_first;
  assign load_arrival   = arrival_valid && seam_ok;
  assign load_ring      = !load_arrival && ring_valid;
  assign ring_pop       = load_ring;
  assign ring_push      = keep && (load_arrival || load_ring);
  assign ring_push_data = updated;

  always_comb begin
    eval_valid_nxt = 1'b0;
    eval_nxt       = updated;
    if (load_arrival) begin
      eval_valid_nxt = 1'b1;
      eval_nxt.tag = arrival.tag;
      eval_nxt.die_a = arrival.die_a;
      eval_nxt.die_b = arrival.die_b;
      eval_nxt.need = 2'b11;
      eval_nxt.blocked = 2'b00;
      eval_nxt.first = !ring_valid && !keep;
    end else if (load_ring) begin
      eval_valid_nxt = 1'b1;
      eval_nxt       = ring_head;
      eval_nxt.first = head_first || pass_now;
    end else if (keep) begin
      eval_valid_nxt = 1'b1;
    end
  end

  // The place of the flagged entry in the ring is counted, so the ring head's flag is known from
  // flops rather than through the read mux of the ring.
  always_comb begin
    first_in_ring_nxt = first_in_ring_r;
    first_place_nxt   = first_place_r;
    if (load_ring) begin
      if (head_first) first_in_ring_nxt = 1'b0;
      else first_place_nxt = first_place_r - 1'b1;
    end
    if (ring_push && eval_r.first) begin
      first_in_ring_nxt = 1'b1;
      first_place_nxt   = ring_count - COUNT_W'(load_ring);
    end
  end

  // reservation of the oldest pass
  always_comb begin
    reserve_valid_nxt  = reserve_valid_r;
    reserve_die_nxt[0] = reserve_die_r[0];
    reserve_die_nxt[1] = reserve_die_r[1];
    if (eval_valid_r && eval_r.first) begin
      reserve_valid_nxt  = grant ? 2'b00 : need;
      reserve_die_nxt[0] = eval_r.die_a;
      reserve_die_nxt[1] = eval_r.die_b;
    end
  end

  // ownership
  always_comb begin
    owned_nxt = owned_r & ~i_release;
    if (grant) begin
      for (int r = 0; r < 2; r++) begin
        if (need[r]) owned_nxt[eval_die[r]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eval_valid_r    <= 1'b0;
      first_in_ring_r <= 1'b0;
      first_place_r   <= '0;
      reserve_valid_r <= 2'b00;
      owned_r         <= '0;
    end else begin
      eval_valid_r    <= eval_valid_nxt;
      first_in_ring_r <= first_in_ring_nxt;
      first_place_r   <= first_place_nxt;
      reserve_valid_r <= reserve_valid_nxt;
      owned_r         <= owned_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    eval_r           <= eval_nxt;
    reserve_die_r[0] <= reserve_die_nxt[0];
    reserve_die_r[1] <= reserve_die_nxt[1];
  end

  // grants to the engine
  assign grant_push              = grant;
  assign grant_push_data.tag     = eval_r.tag;
  assign grant_push_data.blocked = blocked_flags;

  ks_fifo #(
      .WIDTH($bits(die_grant_t)),
      .DEPTH(NUM_TAGS)
  ) grants (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(grant_push),
      .o_push_ready(grants_room),
      .i_push_data (grant_push_data),
      .o_pop_valid (o_grant_valid),
      .i_pop_ready (i_grant_ready),
      .o_pop_data  (o_grant),
      .o_count     (grants_count),
      .o_full      (grants_full),
      .o_empty     (grants_empty)
  );

  assign o_owned = owned_r;

  logic unused_status;
  assign unused_status = ^{arrivals_full, arrivals_empty, ring_full, ring_empty, grants_full,
      grants_empty};

`ifndef SYNTHESIS
  a_wait_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wait_valid |-> wait_ready);
  a_ring_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_push |-> ring_room);
  a_grant_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_push |-> grants_room);
  a_waiting_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(arrivals_count) + int'(ring_count) + int'(grants_count) + int'(eval_valid_r) <= NUM_TAGS);
  a_release_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_release & ~owned_r) == '0);
  a_grant_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant |-> (!need[0] || (!owned_r[eval_r.die_a] && !i_blocked[eval_r.die_a]))
      && (!need[1] || (!owned_r[eval_r.die_b] && !i_blocked[eval_r.die_b])));
  a_distinct_dies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      eval_valid_r |-> eval_r.die_a != eval_r.die_b);
  a_first_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_ring && ring_head.first |-> !(eval_valid_r && eval_r.first));
  a_head_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ring_valid |-> head_first == ring_head.first);
  a_flag_passes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pass_now && ring_valid |-> load_ring && !ring_head.first);
  a_reserve_only_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reserve_valid_r != 2'b00 |-> eval_valid_r || ring_valid);
`endif

endmodule
