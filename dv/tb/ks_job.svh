class ks_job;
  // descriptor
  int tag;
  int code_id;
  int recipe;
  int passes;
  int iterations;
  int channel[2];
  int die[2];
  int block[2];
  int page[2];
  longint unsigned dest;
  bit [7:0] reserved_fill;

  // stimulus
  int code_slot = -1;
  int frame = -1;
  int model = -1;
  int channel_kind = KS_CH_AWGN;
  int snr_mdb = 8000;
  // burst of each replica's read, in codeword bits
  int burst_start[2];
  int burst_length[2];
  int unsigned seed;
  plan_e plan[8][2];

  // packet end placed against the expiry of its transfer
  int window_replica = -1;
  int window_offset;
  longint unsigned window_start;
  int window_port;
  longint unsigned window_end;

  // port of the received packet where copies start on every port
  int twin_port[2];

  // expectation of the descriptor check
  bit accept = 1;
  int cause = CAUSE_NONE;

  // progress seen at the flash port
  int sq_index = -1;
  int sense_count[2];
  int pass_open = -1;
  int passes_evaluated = 0;
  bit settled[2];
  outcome_e outcome[2];
  int outcome_flags;
  longint unsigned sense_cycle[2];
  int sense_offsets[2];
  longint unsigned pass_start_cycle;
  longint unsigned transfer_cycle[2];
  int transfer_id[2];
  longint unsigned end_cycle[2];
  bit model_done;
  bit host_error;
  bit calibrated;

  // host writes
  int data_bytes;
  longint unsigned written_bytes;
  longint unsigned acked_bytes;
  int outstanding_writes;
  longint unsigned last_ack_cycle;

  bit completed;
  longint unsigned submit_cycle;
  longint unsigned complete_cycle;

  function new(int tag_value);
    tag = tag_value;
    foreach (plan[p, r]) plan[p][r] = PLAN_NORMAL;
  endfunction

  function string name();
    return $sformatf("tag %0d (sq %0d)", tag, sq_index);
  endfunction

  function bit covers(longint unsigned address, int bytes);
    return address >= dest && address + bytes <= dest + longint'(data_bytes);
  endfunction

  // little-endian 64-byte descriptor
  function void descriptor(output bit [7:0] bytes[64]);
    foreach (bytes[i]) bytes[i] = reserved_fill ^ 8'(i * 37);
    bytes[0] = 8'(tag);
    bytes[1] = 8'(tag >> 8);
    bytes[2] = 8'(code_id);
    bytes[3] = 8'(recipe);
    bytes[4] = 8'(passes);
    bytes[5] = 8'(iterations);
    for (int r = 0; r < 2; r++) begin
      bytes[8+8*r] = 8'(channel[r]);
      bytes[9+8*r] = 8'(die[r]);
      bytes[10+8*r] = 8'(block[r]);
      bytes[11+8*r] = 8'(block[r] >> 8);
      bytes[12+8*r] = 8'(page[r]);
      bytes[13+8*r] = 8'(page[r] >> 8);
    end
    for (int i = 0; i < 8; i++) bytes[24+i] = 8'(dest >> (8 * i));
  endfunction
endclass
