import "DPI-C" function int ks_code_load_default(int slot);
import "DPI-C" function int ks_code_make_test(int slot, int kind, int seed);
import "DPI-C" function int ks_code_make_dense(int slot, int z, int mb, int nb, int degree,
                                               int parity, int seed);
import "DPI-C" function int ks_code_clear(int slot);
import "DPI-C" function int ks_code_image_set(int slot, int address, int unsigned value);
import "DPI-C" function int ks_code_commit(int slot);
import "DPI-C" function int ks_code_param(int slot, int which);
import "DPI-C" function int unsigned ks_code_image_word(int slot, int address);
import "DPI-C" function int ks_channel_set(int which, int value);
import "DPI-C" function int ks_channel_get(int which);
import "DPI-C" function int ks_frame_new(int code_slot, int channel_kind, int snr_mdb, int unsigned seed);
import "DPI-C" function int ks_frame_new_data(int code_slot, int unsigned seed);
import "DPI-C" function int ks_frame_set_data_byte(int handle, int index, int value);
import "DPI-C" function int ks_frame_encode(int handle);
import "DPI-C" function int ks_frame_free(int handle);
import "DPI-C" function void ks_frame_free_all();
import "DPI-C" function int ks_frame_locator(int handle, int replica, int channel, int die, int block,
                                             int page);
import "DPI-C" function int ks_frame_read(int handle, int replica, int channel_kind, int snr_mdb, int offsets,
                                          int unsigned seed);
import "DPI-C" function int unsigned ks_frame_plane_word(int handle, int replica, int plane, int word_index);
import "DPI-C" function int ks_frame_data_byte(int handle, int index);
import "DPI-C" function int unsigned ks_frame_codeword_word(int handle, int word_index);
import "DPI-C" function int ks_frame_pattern(int handle, int replica, int bit_index);
import "DPI-C" function int ks_frame_zero_count(int handle, int replica);
import "DPI-C" function int ks_frame_syndrome_weight(int handle, int replica);
import "DPI-C" function int ks_frame_partial_syndrome_weight(int handle, int replica, int columns);
import "DPI-C" function int ks_llr_table_set(int die_class, int pattern, int value);
import "DPI-C" function int ks_llr_table_get(int die_class, int pattern);
import "DPI-C" function int ks_llr_table_default(int die_class);
import "DPI-C" function int ks_llr_default_entry(int pattern);
import "DPI-C" function int ks_merge(int entry_a, int weight_a, int entry_b, int weight_b);
import "DPI-C" function int ks_frame_merge(int handle, int class_a, int weight_a, int class_b, int weight_b);
import "DPI-C" function int ks_frame_set_llr(int handle, int bit_index, int value);
import "DPI-C" function int ks_frame_llr(int handle, int bit_index);
import "DPI-C" function int ks_reg_set(int which, int value);
import "DPI-C" function int ks_reg_get(int which);
import "DPI-C" function int ks_classify(int delivered_a, int delivered_b, int zero_count_a, int zero_count_b,
                                        int syndrome_a, int syndrome_b);
import "DPI-C" function int ks_budget(int descriptor_iterations);
import "DPI-C" function int ks_decode(int code_slot, int handle, int budget);
import "DPI-C" function int ks_dec_layers(int handle);
import "DPI-C" function int ks_dec_iterations(int handle);
import "DPI-C" function int unsigned ks_dec_word(int handle, int word_index);
import "DPI-C" function int ks_dec_trace(int step, int which);
import "DPI-C" function int ks_dec_trace_parity(int step, int lane);
import "DPI-C" function int ks_dec_crc_ok(int handle);
import "DPI-C" function int unsigned ks_crc32c_byte(int unsigned crc, int byte_value);
import "DPI-C" function int unsigned ks_crc32c_string(string text);
import "DPI-C" function int ks_die_class_set(int channel, int die, int die_class);
import "DPI-C" function int ks_job_new(int code_slot, int frame_handle, int max_passes,
                                       int descriptor_iterations);
import "DPI-C" function int ks_job_pass(int job, int outcome_a, int outcome_b);
import "DPI-C" function int ks_job_host_error(int job);
import "DPI-C" function int ks_job_field(int job, int which);
import "DPI-C" function int ks_job_dma_byte(int job, int index);
import "DPI-C" function int ks_job_free(int job);
import "DPI-C" function int ks_cal_clear();
import "DPI-C" function int ks_cal_reset();
import "DPI-C" function int ks_cal_count_frame(int code_slot, int handle, int class_a, int weight_a,
                                               int class_b, int weight_b);
import "DPI-C" function int unsigned ks_cal_count(int die_class, int pattern, int bit_value);
import "DPI-C" function int ks_cal_count_set(int die_class, int pattern, int bit_value, int unsigned value);
import "DPI-C" function int unsigned ks_cal_frames();
import "DPI-C" function int unsigned ks_cal_frames_since();
import "DPI-C" function int unsigned ks_cal_total(int die_class);
import "DPI-C" function int ks_cal_entry(int unsigned count0, int unsigned count1, int scale);
import "DPI-C" function int unsigned ks_cal_derive_tables();
import "DPI-C" function int unsigned ks_cal_derive();
import "DPI-C" function int ks_cal_derive_start();
import "DPI-C" function int unsigned ks_cal_derive_take();
import "DPI-C" function int ks_cal_derive_end();
import "DPI-C" function int ks_cal_busy();
import "DPI-C" function int ks_cal_holding();
import "DPI-C" function int ks_cal_threshold_write(int value);
import "DPI-C" function int unsigned ks_cal_held_frames();
import "DPI-C" function int ks_track_log8(int unsigned x);
import "DPI-C" function int ks_track_step(int unsigned low, int unsigned high, int gain, int dead_band,
                                          int step_max);
import "DPI-C" function int ks_track_new_offset(int anchor, int step, int limit);
import "DPI-C" function int ks_sat8(int x);
import "DPI-C" function int ks_sense_offsets(int entry, int pass, int enable, int tracked);
import "DPI-C" function int ks_sense_record(int offsets);
import "DPI-C" function int ks_track_reset();
import "DPI-C" function int ks_track_params(int min_count, int gain, int dead_band, int step_max, int limit);
import "DPI-C" function int ks_track_enable(int enable);
import "DPI-C" function int ks_track_enabled();
import "DPI-C" function int ks_track_write_offset(int die_class, int value);
import "DPI-C" function int ks_track_clear();
import "DPI-C" function int ks_cal_count_frame_tracked(int code_slot, int handle, int class_a, int weight_a,
                                                       int record_a, int class_b, int weight_b, int record_b);
import "DPI-C" function int ks_track_pending(int die_class);
import "DPI-C" function int ks_track_decision(int die_class);
import "DPI-C" function int ks_track_move(int die_class);
import "DPI-C" function int ks_track_offset(int die_class);
import "DPI-C" function int unsigned ks_track_low(int die_class);
import "DPI-C" function int unsigned ks_track_high(int die_class);
import "DPI-C" function int ks_track_anchor(int die_class);
import "DPI-C" function int unsigned ks_track_moves();
import "DPI-C" function int ks_track_set(int die_class, int unsigned low, int unsigned high, int anchor);
import "DPI-C" function int ks_expiry_outcome(int code_slot, int frame, int descriptor_iterations, int replica,
                                              int other_outcome, int status, int passes, int iterations,
                                              int excluded, int sweight_a, int sweight_b, int flags,
                                              int zcount_a, int zcount_b);
import "DPI-C" function int ks_expiry_bound(int code_slot, int timeout, int ports, int slots, int alone,
                                            int responses, int close_delay, int which);
