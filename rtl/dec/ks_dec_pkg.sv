package ks_dec_pkg;
  import ks_pkg::*;

  localparam int INDEX_W = DEG_W;
  localparam int MSG_W = 6;
  localparam int LAYER_W = $clog2(((1 << ITER_W) - 1) * MB_MAX);
  localparam int DEGREE_W = DEG_W + 1;

  // copies of lane-wide controls, one per group of lanes
  localparam int GROUPS = 16;
  localparam int GROUP_LANES = LANES / GROUPS;

  // lane slices, none of which straddles a Z of 128
  localparam int SLICES = 8;
  localparam int SLICE_LANES = LANES / SLICES;
  localparam int SLICE_GROUPS = SLICE_LANES / GROUP_LANES;

  localparam int POST_MAX = 127;
  localparam int HALF_LANES = LANES / 2;

  typedef logic signed [POST_W-1:0] post_t;
  typedef logic signed [MSG_W-1:0] msg_t;
  typedef logic [MAG_W-1:0] mag_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [LAYER_W-1:0] layer_t;
  typedef logic [CIRC_W-1:0] edge_addr_t;
  typedef logic [DEGREE_W-1:0] degree_t;

  typedef post_t [LANES-1:0] post_vec_t;
  typedef post_t [SLICE_LANES-1:0] slice_post_t;

  typedef struct packed {
    mag_t   min1;
    mag_t   min2;
    index_t index;
    logic   sign_product;
  } check_t;

  typedef check_t [SLICE_LANES-1:0] slice_check_t;

  // stage of the write phase that a read forwards from, as seen at issue
  typedef enum logic [2:0] {
    FORWARD_NONE = 3'd0,
    FORWARD_W2   = 3'd2,
    FORWARD_W3   = 3'd3,
    FORWARD_W4   = 3'd4,
    FORWARD_W5   = 3'd5,
    FORWARD_W6   = 3'd6
  } forward_e;

  localparam int FORWARD_FIRST = 2;
  localparam int FORWARD_LAST = 6;

  localparam check_t CHECK_INIT = '{min1: '1, min2: '1, index: '0, sign_product: 1'b0};

  // one circulant on its way down the read pipeline
  typedef struct packed {
    column_t    column;
    shift_t     shift;
    row_t       row;
    edge_addr_t address;
    index_t     position;
    logic       first;
    logic       last;
    layer_t     layer;
    iter_t      iteration;
    logic       final_layer;
    forward_e   forward;
  } edge_t;

  // the part of an edge that the write phase needs
  typedef struct packed {
    column_t column;
    shift_t  shift;
    logic    last;
    layer_t  layer;
    iter_t   iteration;
    logic    final_layer;
  } write_tag_t;

  // a write of the write phase, as the issue stage compares it
  typedef struct packed {
    logic    valid;
    column_t column;
    layer_t  layer;
  } write_stage_t;

  typedef write_stage_t [FORWARD_LAST:FORWARD_FIRST] write_stages_t;

  // The position is stored once per lane group, so each group reads its own copy. The tag is
  // kept in the spine, since the issue stage needs it a cycle ahead of the entry.
  typedef struct packed {
    slice_post_t               q;
    logic [SLICE_LANES-1:0]    hard;
    index_t [SLICE_GROUPS-1:0] position;
  } slice_entry_t;

  localparam logic signed [POST_W:0] POST_HIGH = (POST_W + 1)'(POST_MAX);
  localparam logic signed [POST_W:0] POST_LOW = -(POST_W + 1)'(POST_MAX);

  // A column folds inside a flop array of NB_MAX entries. Columns of a loaded code stay below
  // NB_MAX, so no reachable read changes.
  function automatic column_t column_in_range(column_t column);
    return column_t'(ks_ram_pkg::index_in_range(32'(column), NB_MAX, COL_W));
  endfunction

  // hard decision
  function automatic logic negative(post_t value);
    return value < 0;
  endfunction

  function automatic post_t sat_post(logic signed [POST_W:0] value);
    if (value > POST_HIGH) return post_t'(POST_HIGH);
    if (value < POST_LOW) return post_t'(POST_LOW);
    return post_t'(value);
  endfunction

  // message of one edge, 0.75 scaling by shift-add
  function automatic msg_t rebuild(check_t state, logic sign, index_t position);
    mag_t m;
    mag_t magnitude;
    m = (position == state.index) ? state.min2 : state.min1;
    magnitude = (m >> 1) + (m >> 2);
    return (state.sign_product ^ sign) ? -msg_t'(magnitude) : msg_t'(magnitude);
  endfunction

  function automatic post_t sub_message(post_t posterior, msg_t message);
    return sat_post((POST_W + 1)'(posterior) - (POST_W + 1)'(message));
  endfunction

  function automatic post_t add_message(post_t q, msg_t message);
    return sat_post((POST_W + 1)'(q) + (POST_W + 1)'(message));
  endfunction

  function automatic mag_t clip_magnitude(post_t q);
    logic [POST_W-1:0] magnitude;
    magnitude = unsigned'(negative(q) ? -q : q);
    return (magnitude > POST_W'(mag_t'('1))) ? '1 : mag_t'(magnitude);
  endfunction

  // serial two-minimum search, a tie leaves min1 equal to min2
  function automatic check_t min_update(check_t state, mag_t m, logic sign, index_t position);
    check_t next;
    next = state;
    if (m < state.min1) begin
      next.min2  = state.min1;
      next.min1  = m;
      next.index = position;
    end else if (m < state.min2) begin
      next.min2 = m;
    end
    next.sign_product = state.sign_product ^ sign;
    return next;
  endfunction

endpackage
