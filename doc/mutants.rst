Mutation tests
==============

The mutation tests measure whether the unit tests notice a small fault in the RTL. A mutant is a one-line change to the RTL of a unit. It is applied to a copy of the source tree under ``build/mutants/<id>/`` and run against one unit test under the simulator. The mutants are deliberate test faults and are never applied to the RTL that is built or delivered.

Table and runner
----------------

The table ``dv/mutants/mutants.tsv`` has one row for each mutant, with its id, unit, file, line, the old and the new text of the line, and the test that should catch it. The first 30 rows were drawn once with ``dv/scripts/mutants.py draw --count 30 --seed 20261220`` over the unit RTL files, packages excluded. Rows M031 to M034 were added with ``dv/scripts/mutants.py draw --count 4 --seed 20261220 rtl/dec/ks_dec_forward.sv`` over the forward stage of the decoder core, and rows M035 to M039 with ``dv/scripts/mutants.py draw --count 5`` over the calibration files (``rtl/calib``, package excluded). Rows M040 to M049 were added with ``dv/scripts/mutants.py draw --count 10 --seed 20261220 rtl/dec/ks_dec_slice.sv rtl/dec/ks_dec_spine.sv`` over the lane slice and the spine of the decoder core. Rows M050 and M051 were added with ``dv/scripts/mutants.py draw --count 2 --seed 20261220 rtl/ingest/ks_soft_slot.sv rtl/ingest/ks_soft_buffer.sv`` when the soft buffer was rebuilt from slot slices, in place of M011, which left the table then because its line is gone. Both fell on ks_soft_buffer. Their lines are gone since the soft buffer gained one shared write channel, and rows M063 and M064 were drawn in their place with ``dv/scripts/mutants.py draw --count 2 --seed 20261221 rtl/ingest/ks_soft_slot.sv rtl/ingest/ks_soft_buffer.sv``. Both fell on ks_soft_buffer again, and were given tb_sense_path, the test that instantiates the soft buffer, in place of the unit's first test, tb_code_table. Row M063 left the table when the soft buffer gained one read port and one read tree, because its line is gone, and row M065 was drawn in its place with ``dv/scripts/mutants.py draw --count 1 --seed 20261222 rtl/ingest/ks_soft_slot.sv rtl/ingest/ks_soft_buffer.sv``. It fell on ks_soft_buffer and was given tb_sense_path for the same reason. Rows M066 to M073 were drawn with ``dv/scripts/mutants.py draw --count 8 --seed 20261222 --since 68e9eae`` over the calibration and sequencer files that read-threshold tracking changed (ks_cal_track, ks_calib, ks_seq_engine, ks_seq_regs and ks_seq), keeping to the lines that the feature added or changed since commit 68e9eae, the RTL before it. All eight fell on calibration, four of them on control lines. They were given tb_calib_track, the unit test of tracking, in place of the unit's first test. Row M067 left the table when the weak-band sum of both replicas came to be added from registered pair sums, because its line is gone, and row M074 was drawn in its place with ``dv/scripts/mutants.py draw --count 1 --seed 20261222 --since 51ada02 rtl/calib/ks_cal_track.sv`` over the lines of that change. It fell on a data line, as no control line changed, and was given tb_calib_track, as the other tracking rows. Row M025 left the table when the register slave replaced its line in the code table. Rows M060 to M062 were drawn with ``dv/scripts/mutants.py draw --count 1 --seed 20261221 rtl/ingest/ks_code_table.sv``, which keeps the share of the ingest unit, and ``dv/scripts/mutants.py draw --count 2 --seed 20261221 rtl/common/ks_csr_slave.sv`` over the register slave, and renumbered from M040 to M042. Half of the lines come from control logic (processes and assignments that name a state, valid, ready, count, busy or grant signal) and half from the rest. The fault of each line is the first that applies from a fixed list of operators, tried from a place that depends on the row. The operators swap a comparison or logic operator (``==`` and ``!=``, ``&&`` and ``||``, ``<`` and ``<=``), flip a constant, drop a term or invert a condition. The table is fixed. A row leaves it only if its line is gone or the mutant does not build, and later draws only add rows. Rows M024, M026 and M031 to M034 left the table when the decoder core was built of lane slices and a spine. Their lines, in ks_dec_core, ks_dec_qfifo and ks_dec_forward, are gone, and the forward stage is no longer a module of its own.

``make mutants`` runs every row of the units listed in ``dv/mutants/units.txt``. For each row the runner copies ``rtl/`` and ``dv/``, replaces the line, builds the test and runs it under the simulator from a random initial state of the unit, as ``make test`` does. A mutant is killed when its test fails and survives when the test passes. A survivor must get a test that kills it or a proof that it is equivalent to the RTL. At most two survivors may be waived instead, each with a reason in ``dv/mutants/waivers.txt``. The runner reports a waived mutant as waived, and a mutant whose proof has passed as equivalent without running its test. ``make mutants`` fails on any survivor, and on any mutant that does not build, whose line is gone or whose test hits the wall-clock limit.

Results
-------

The last run of ``.ci/run``, on the soft buffer with port registers and a copy of the write channel for each read group, ended ``make mutants`` with ``5 equivalent, 40 killed, 1 waived`` for the 46 rows, M060 among the equivalent ones and M064 the waived one. The table gives the verdict of each row in that run. The run before it, on the decoder core built of lane slices, the soft buffer built of slot slices and the register slave, ended with ``4 equivalent, 41 killed, 1 waived``. M018, M020, M021 and M047 are proved equivalent (below), and M020's proof was run again on the changed slot allocator (``dv/mutants/equiv/prove.py --jobs 2 M020``) and passed. M060 was then waived, as equivalent under the register bus protocol, which holds a request until it is answered. It has since been proved equivalent under that protocol (below), its waiver is withdrawn, and its row run alone with ``dv/scripts/mutants.py run --ids M060`` counts it as equivalent. M036, M040, M042, M043 and M050 first survived and are now killed (below). After the 1R1W RAM wrapper began packing narrow memories and the decoder core registered its request inputs, rows M016, M023 and M040 to M049 were run again (``dv/scripts/mutants.py run --ids`` with the simulator commands of ``tools/tools.mk``) and kept their verdicts: 11 killed and M047 equivalent. The proof of M047 was then run to its end on the packed wrapper (``dv/mutants/equiv/prove.py --jobs 2 M047``) and proved all 1,470 partitions in 13 minutes. An earlier run of it on a heavily loaded machine had been stopped after 25 minutes with 76 partitions passed and none failed.

The soft buffer's shared write channel and the accumulator that counts one packet while the next accumulates changed the files of rows M005, M014, M020, M021, M063 and M064. ``dv/scripts/mutants.py run --ids M005 M014 M063 M064 --jobs 2``, with the simulator commands of the make include in tools/, then gave ``3 killed, 1 waived``. M064 survived tb_sense_path before its waiver, as it changes nothing at 4 or 16 slots, and is the only waiver (``dv/mutants/waivers.txt`` gives its reason). The proofs of M020 and M021 were run again on the changed modules and passed (below). The port registers and group copies of the soft buffer moved the line of M063 from 321 to 429 and left both lines in place. ``dv/scripts/mutants.py run --ids M063 M064 --jobs 2`` then gave ``1 killed, 1 waived``: M063 is still killed by tb_sense_path, and M064 still changes nothing at 4 or 16 slots.

The soft buffer's single read port changed the files of rows M015, M036 to M039, M064 and M065 and the units that tb_sense_path, tb_calib and tb_mapper run. It moved the lines of M036 and M037 in ks_cal_count from 100 and 110 to 114 and 124, of M038 and M039 in ks_calib from 388 and 374 to 390 and 376, and of M064 from 37 to 38, and left their text unchanged. ``dv/scripts/mutants.py run --ids M005 M014 M015 M020 M021 M035 M036 M037 M038 M039 M064 M065 --jobs 2``, every row whose file changed or whose test is one of these three, with the simulator commands of the make include in tools/, then gave ``2 equivalent, 9 killed, 1 waived``. M020 and M021 are counted as equivalent by their committed proofs, which were not run again because their modules did not change. M064 still changes nothing at 4 or 16 slots, and M065 is killed by tb_sense_path. The table gives the verdicts of this run for these rows and those of the last run of ``.ci/run`` for the others, which were not run again.

The fold of pointers past the end in ``ks_fifo`` and the return of the syndrome accumulator's hard and packet queues to six entries moved the line of M028 in ks_fifo from 67 to 79, and those of M014 and M021 in ks_ingest_syndrome from 320 and 398 to 318 and 396, and left their text unchanged. ``dv/scripts/mutants.py run --ids M005 M014 M020 M021 M028 M064 M065 --jobs 1``, the rows of the two changed files and every row of tb_sense_path, with the simulator commands of the make include in tools/, then gave ``2 equivalent, 4 killed, 1 waived`` with the same verdict for every row as before. M020 and M021 are counted by their committed proofs. The proof of M021 has not been run to its end on the six-entry queues (``dv/mutants/equiv/M021/README.rst``).

Rows M066 to M073 were first run alone with ``dv/scripts/mutants.py run --ids M066 M067 M068 M069 M070 M071 M072 M073 --jobs 2``, with the simulator commands of the make include in tools/. tb_calib_track killed five of them. M068 (the reset mask of calibration's change pulse dropped) survived, and tb_calib_track now resets calibration at each cycle of a TRACK_OFFSET write's access and fails on a change pulse in reset, which kills it. M071 (the generate loop of the tracking eligibility widened past the replicas) and M073 (the step limit compared with ``>=`` instead of ``>``) change nothing and are proved equivalent (below). Read-threshold tracking and the registered count selection moved the lines of M001, M009, M010 and M027 in ks_seq_engine, M003 in ks_seq_regs, M015 in ks_mapper and M038 and M039 in ks_calib, and left their text unchanged. ``dv/scripts/mutants.py run --ids M001 M003 M009 M010 M015 M027 M038 M039 --jobs 2`` then gave ``8 killed``. After the counts of the claimed classes were selected a cycle ahead, which moved the lines of M068 to M070, M072 and M073, the proofs of M071 and M073 were run again (``dv/mutants/equiv/prove.py M071 M073``) and passed, and the eight tracking rows run alone gave ``2 equivalent, 6 killed``. Registering the tracking sums then moved the lines of M067 to M073 once more, with their text unchanged, and a run of ``.ci/run`` on that RTL counted them as ``line gone`` before the table followed. With the table moved, ``dv/mutants/equiv/prove.py --jobs 2 M071 M073`` passed again and ``dv/scripts/mutants.py run --ids M066 M067 M068 M069 M070 M071 M072 M073 --jobs 3`` gave ``2 equivalent, 6 killed``. That run of ``.ci/run`` gave every other row its verdict of the table (``5 equivalent, 41 killed, 1 waived`` over the 47 rows before tracking).

The registered scoreboard lookup of the decoder core moved the lines of M043, M045, M046 and M049 in ks_dec_spine from 252, 347, 303 and 184 to 258, 353, 309 and 186, and left their text unchanged. ``dv/scripts/mutants.py run --ids M016 M040 M041 M042 M043 M044 M045 M046 M047 M048 M049 --jobs 2``, every row of tb_dec_core, with the simulator commands of the make include in tools/, then gave ``1 equivalent, 10 killed`` with the same verdict for every row as before. M047 is counted by its committed proof, as its module did not change.

Forming the iteration budget once at the accept moved the lines of M001, M009, M010 and M027 in ks_seq_engine from 450, 646, 529 and 389 to 445, 641, 524 and 388, and that of M002 in ks_front_check from 91 to 92, and left their text unchanged. ``dv/scripts/mutants.py run --ids M001 M002 M009 M010 M027 --jobs 2``, with the simulator commands of the make include in tools/, then gave ``5 killed``.

.. list-table::
   :header-rows: 1
   :widths: 6 6 18 28 28 8 6

   * - id
     - unit
     - file:line
     - old
     - new
     - test
     - result
   * - M001
     - seq
     - rtl/seq/ks_seq_engine.sv:445
     - ``: s2_ctx_r.replica[event_replica].state == REPLICA_TRANSFERRING;``
     - ``: s2_ctx_r.replica[event_replica].state != REPLICA_TRANSFERRING;``
     - tb_seq
     - killed
   * - M002
     - front
     - rtl/front/ks_front_check.sv:92
     - ``assign recipe_ok = !fault_r.recipe_range && i_recipe_valid[desc_r.recipe[RECIPE_W-1:0]];``
     - ``assign recipe_ok = !fault_r.recipe_range || i_recipe_valid[desc_r.recipe[RECIPE_W-1:0]];``
     - tb_front_end
     - killed
   * - M003
     - seq
     - rtl/seq/ks_seq_regs.sv:251
     - ``if (i_expired) timeout_count_r <= timeout_count_r + 1'b1;``
     - ``if (i_expired) timeout_count_r <= timeout_count_r - 1'b1;``
     - tb_seq
     - killed
   * - M004
     - seq
     - rtl/seq/ks_flash_port.sv:106
     - ``assign out_fire = out_valid_r && i_freq_ready;``
     - ``assign out_fire = out_valid_r;``
     - tb_seq
     - killed
   * - M005
     - ingest
     - rtl/ingest/ks_slot_alloc.sv:139
     - ``(i_load_end_valid && int'(i_load_end_slot) == s));``
     - ``(i_load_end_valid && int'(i_load_end_slot) != s));``
     - tb_sense_path
     - killed
   * - M006
     - front
     - rtl/front/ks_host_master.sv:199
     - ``id: WRITE_ID_BASE + HOST_ID_W'(aw_grant_index),``
     - ``id: WRITE_ID_BASE - HOST_ID_W'(aw_grant_index),``
     - tb_host_master
     - killed
   * - M007
     - mapper
     - rtl/mapper/ks_dispatcher.sv:202
     - ``else if (assign_fire && grant[c])``
     - ``else if (assign_fire)``
     - tb_dispatcher
     - killed
   * - M008
     - front
     - rtl/front/ks_front_post.sv:331
     - ``assign o_code_release_valid = code_release_valid_r && i_rst_n;``
     - ``assign o_code_release_valid = code_release_valid_r;``
     - tb_front_end
     - killed
   * - M009
     - seq
     - rtl/seq/ks_seq_engine.sv:641
     - ``s3_valid_r <= 1'b0;``
     - ``s3_valid_r <= 1'b1;``
     - tb_seq
     - killed
   * - M010
     - seq
     - rtl/seq/ks_seq_engine.sv:524
     - ``actions.close_valid = s3_r.event_data.kind == EVENT_TIMEOUT``
     - ``actions.close_valid = s3_r.event_data.kind != EVENT_TIMEOUT``
     - tb_seq
     - killed
   * - M012
     - seq
     - rtl/seq/ks_flash_port.sv:164
     - ``out_valid_r <= 1'b0;``
     - ``out_valid_r <= 1'b1;``
     - tb_seq
     - killed
   * - M013
     - ingest
     - rtl/ingest/ks_code_check.sv:209
     - ``assign o_busy = walk_r != WALK_IDLE;``
     - ``assign o_busy = walk_r == WALK_IDLE;``
     - tb_code_table
     - killed
   * - M014
     - ingest
     - rtl/ingest/ks_ingest_syndrome.sv:318
     - ``r2_valid_r <= 1'b0;``
     - ``r2_valid_r <= 1'b1;``
     - tb_sense_path
     - killed
   * - M015
     - mapper
     - rtl/mapper/ks_mapper.sv:101
     - ``LOAD_READ: if (read_fire && read_column_r == last_column) state_nxt = LOAD_DRAIN;``
     - ``LOAD_READ: if (!(read_fire && read_column_r == last_column)) state_nxt = LOAD_DRAIN;``
     - tb_mapper
     - killed
   * - M016
     - dec
     - rtl/dec/ks_dec_unload.sv:40
     - ``if (!i_rst_n) begin``
     - ``if (!(!i_rst_n)) begin``
     - tb_dec_core
     - killed
   * - M017
     - mapper
     - rtl/mapper/ks_dispatcher.sv:159
     - ``assign copy_ended = last_return && task_r.core == core_t'(c) && task_r.buffer == BUFFER;``
     - ``assign copy_ended = last_return || task_r.core == core_t'(c) && task_r.buffer == BUFFER;``
     - tb_dispatcher
     - killed
   * - M018
     - front
     - rtl/front/ks_front_post.sv:307
     - ``if (!i_rst_n) base_high_next_r <= '0;``
     - ``if (!i_rst_n) base_high_next_r <= '1;``
     - tb_front_end
     - equivalent
   * - M019
     - seq
     - rtl/seq/ks_seq_dies.sv:212
     - ``if (!i_rst_n) begin``
     - ``if (!(!i_rst_n)) begin``
     - tb_seq
     - killed
   * - M020
     - ingest
     - rtl/ingest/ks_slot_alloc.sv:183
     - ``for (int s = 0; s < NUM_SLOTS; s++) begin``
     - ``for (int s = 0; s <= NUM_SLOTS; s++) begin``
     - tb_sense_path
     - equivalent
   * - M021
     - ingest
     - rtl/ingest/ks_ingest_syndrome.sv:396
     - ``for (genvar k = 0; k < CHUNKS; k++) begin : g_chunk``
     - ``for (genvar k = 0; k <= CHUNKS; k++) begin : g_chunk``
     - tb_sense_path
     - equivalent
   * - M022
     - ingest
     - rtl/ingest/ks_code_check.sv:185
     - ``if (degree_r == '0) bad_layer_r <= 1'b1;``
     - ``if (degree_r == '0) bad_layer_r <= 1'b0;``
     - tb_code_table
     - killed
   * - M023
     - common
     - rtl/common/ks_ram_1r1w.sv:28
     - ``if (i_wr_en) memory[i_wr_addr] <= i_wr_data;``
     - ``if (!(i_wr_en)) memory[i_wr_addr] <= i_wr_data;``
     - tb_ks_ram
     - killed
   * - M027
     - seq
     - rtl/seq/ks_seq_engine.sv:388
     - ``ctx.flags[FLAG_TIMEOUT_A+int'(event_replica)] = 1'b1;``
     - ``ctx.flags[FLAG_TIMEOUT_A+int'(event_replica)] = 1'b0;``
     - tb_seq
     - killed
   * - M028
     - common
     - rtl/common/ks_fifo.sv:79
     - ``if (pop_fire) rd_ptr_r <= (rd_ptr_r == PTR_WIDTH'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;``
     - ``if (pop_fire) rd_ptr_r <= (rd_ptr_r == PTR_WIDTH'(DEPTH - 1)) ? '1 : rd_ptr_r + 1'b1;``
     - tb_ks_fifo
     - killed
   * - M029
     - wb
     - rtl/wb/ks_writeback.sv:447
     - ``.i_pop_ready (record_pop && record_head.dma),``
     - ``.i_pop_ready (record_pop),``
     - tb_writeback
     - killed
   * - M030
     - ingest
     - rtl/ingest/ks_code_table.sv:321
     - ``if (check_done) begin``
     - ``if (!(check_done)) begin``
     - tb_code_table
     - killed
   * - M035
     - calib
     - rtl/calib/ks_cal_derive.sv:182
     - ``if (state_r == WALK_LOAD) begin``
     - ``if (!(state_r == WALK_LOAD)) begin``
     - tb_calib
     - killed
   * - M036
     - calib
     - rtl/calib/ks_cal_count.sv:114
     - ``column_valid_r <= 1'b0;``
     - ``column_valid_r <= 1'b1;``
     - tb_calib
     - killed
   * - M037
     - calib
     - rtl/calib/ks_cal_count.sv:124
     - ``end else if (column_valid_r) begin``
     - ``end else if (!(column_valid_r)) begin``
     - tb_calib
     - killed
   * - M038
     - calib
     - rtl/calib/ks_calib.sv:426
     - ``if (!i_rst_n) begin``
     - ``if (!(!i_rst_n)) begin``
     - tb_calib
     - killed
   * - M039
     - calib
     - rtl/calib/ks_calib.sv:412
     - ``for (int bin = 0; bin < BINS; bin++) begin``
     - ``for (int bin = 0; bin <= BINS; bin++) begin``
     - tb_calib
     - killed
   * - M040
     - dec
     - rtl/dec/ks_dec_slice.sv:309
     - ``check_wr_en_r <= valid8_r[0] && last8_r[0];``
     - ``check_wr_en_r <= valid8_r[0];``
     - tb_dec_core
     - killed
   * - M041
     - dec
     - rtl/dec/ks_dec_spine.sv:113
     - ``if (i_release_valid && i_release_buffer == (b != 0)) state_r[b] <= BUFFER_FREE;``
     - ``if (!(i_release_valid && i_release_buffer == (b != 0))) state_r[b] <= BUFFER_FREE;``
     - tb_dec_core
     - killed
   * - M042
     - dec
     - rtl/dec/ks_dec_spine.sv:93
     - ``assign filling = (i_load_valid && i_load_buffer == (b != 0))``
     - ``assign filling = (i_load_valid && i_load_buffer != (b != 0))``
     - tb_dec_core
     - killed
   * - M043
     - dec
     - rtl/dec/ks_dec_spine.sv:258
     - ``assign o_old_first     = stage_valid_r[5] && stage_edge_r[5].first;``
     - ``assign o_old_first     = stage_valid_r[5] || stage_edge_r[5].first;``
     - tb_dec_core
     - killed
   * - M044
     - dec
     - rtl/dec/ks_dec_slice.sv:262
     - ``if (!i_rst_n || i_flush) valid8_r[g] <= 1'b0;``
     - ``if (!i_rst_n || i_flush) valid8_r[g] <= 1'b1;``
     - tb_dec_core
     - killed
   * - M045
     - dec
     - rtl/dec/ks_dec_spine.sv:353
     - ``direct_shift_r <= 1'b0;``
     - ``direct_shift_r <= 1'b1;``
     - tb_dec_core
     - killed
   * - M046
     - dec
     - rtl/dec/ks_dec_spine.sv:309
     - ``else wr_en_r <= load || commit;``
     - ``else wr_en_r <= load && commit;``
     - tb_dec_core
     - killed
   * - M047
     - dec
     - rtl/dec/ks_dec_slice.sv:301
     - ``for (int k = 0; k < SLICE_LANES; k++) sign_wr_data_r[k] <= negative(q_r[k]);``
     - ``for (int k = 0; k <= SLICE_LANES; k++) sign_wr_data_r[k] <= negative(q_r[k]);``
     - tb_dec_core
     - equivalent
   * - M048
     - dec
     - rtl/dec/ks_dec_spine.sv:135
     - ``.i_pop_ready (!decoding_r && !flush_r),``
     - ``.i_pop_ready (!decoding_r || !flush_r),``
     - tb_dec_core
     - killed
   * - M049
     - dec
     - rtl/dec/ks_dec_spine.sv:186
     - ``assign run = decoding_r && !flush_r;``
     - ``assign run = decoding_r || !flush_r;``
     - tb_dec_core
     - killed
   * - M060
     - ingest
     - rtl/ingest/ks_code_table.sv:332
     - ``if (request) begin``
     - ``if (!(request)) begin``
     - tb_code_table
     - equivalent
   * - M061
     - common
     - rtl/common/ks_csr_slave.sv:33
     - ``rdata_r <= i_respond && !i_error && !i_csr_req.write ? i_rdata : '0;``
     - ``rdata_r <= i_respond && !i_error && !i_csr_req.write ? i_rdata : '1;``
     - tb_ks_csr_slave
     - killed
   * - M062
     - common
     - rtl/common/ks_csr_slave.sv:28
     - ``error_r <= 1'b0;``
     - ``error_r <= 1'b1;``
     - tb_ks_csr_slave
     - killed
   * - M064
     - ingest
     - rtl/ingest/ks_soft_buffer.sv:38
     - ``localparam int INDEX_W = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1;``
     - ``localparam int INDEX_W = (NUM_SLOTS >= 1) ? $clog2(NUM_SLOTS) : 1;``
     - tb_sense_path
     - waived
   * - M065
     - ingest
     - rtl/ingest/ks_soft_buffer.sv:224
     - ``else held_valid_r <= accept | (held_valid_r & ~take);``
     - ``else held_valid_r <= accept | (held_valid_r | ~take);``
     - tb_sense_path
     - killed
   * - M066
     - calib
     - rtl/calib/ks_calib.sv:431
     - ``if (store_write) class_valid_r[commit_class_r] <= 1'b1;``
     - ``if (store_write) class_valid_r[commit_class_r] <= 1'b0;``
     - tb_calib_track
     - killed
   * - M068
     - calib
     - rtl/calib/ks_cal_track.sv:548
     - ``assign o_track_valid  = change_valid_r && i_rst_n;``
     - ``assign o_track_valid  = change_valid_r;``
     - tb_calib_track
     - killed
   * - M069
     - calib
     - rtl/calib/ks_cal_track.sv:493
     - ``if (move_state_r == MOVE_SCALE) product_r <= magnitude_r * move_gain_r;``
     - ``if (!(move_state_r == MOVE_SCALE)) product_r <= magnitude_r * move_gain_r;``
     - tb_calib_track
     - killed
   * - M070
     - calib
     - rtl/calib/ks_cal_track.sv:377
     - ``if (update[r]) begin``
     - ``if (!(update[r])) begin``
     - tb_calib_track
     - killed
   * - M071
     - calib
     - rtl/calib/ks_cal_track.sv:252
     - ``for (genvar r = 0; r < REPLICAS; r++) begin : g_eligible``
     - ``for (genvar r = 0; r <= REPLICAS; r++) begin : g_eligible``
     - tb_calib_track
     - equivalent
   * - M072
     - calib
     - rtl/calib/ks_cal_track.sv:453
     - ``else if (move_cancel) move_cancelled_r <= 1'b1;``
     - ``else if (move_cancel) move_cancelled_r <= 1'b0;``
     - tb_calib_track
     - killed
   * - M073
     - calib
     - rtl/calib/ks_cal_track.sv:461
     - ``assign limited = scaled > SCALED_W'(move_step_max_r) ? move_step_max_r : scaled[TRACK_STEP_W-1:0];``
     - ``assign limited = scaled >= SCALED_W'(move_step_max_r) ? move_step_max_r : scaled[TRACK_STEP_W-1:0];``
     - tb_calib_track
     - equivalent
   * - M074
     - calib
     - rtl/calib/ks_cal_track.sv:237
     - ``if (i_commit_quiet || i_commit_start) begin``
     - ``if (!(i_commit_quiet || i_commit_start)) begin``
     - tb_calib_track
     - killed

M050 first survived tb_sense_path and was then killed by an assertion of ks_soft_buffer on the slot of a granted write. Its line, like that of M051, went with the port registers when the soft buffer gained its shared write channel.

The first run of the table left six survivors. Three of them are now killed by checks added to the unit tests.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - id
     - check that kills it
   * - M008
     - tb_front_end resets the front end in each cycle from the handoff of a completion up to its code-version release, so that one reset starts in the cycle of the release pulse. Every ready, valid and pulse output must be low in every reset cycle.
   * - M011
     - tb_sense_path required the load and calibration data strobes to be low from the second reset cycle on, and every calibration strobe to answer a calibration read taken the read latency before. The row has since left the table with its line.
   * - M022
     - tb_code_table commits two images whose only fault is a layer of one entry, once as the first and once as the last layer of the schedule, and expects commit result 6.

Equivalent mutants
------------------

M018, M020, M021, M047 and M060 cannot be seen at the ports of the modules that their tests drive. Each is proved equivalent with eqy, which compares the module with a copy that holds the mutant, except M060, whose proof is a Yosys script that runs the same equivalence passes on the whole code table under the register bus protocol (``dv/mutants/equiv/M060/README.rst``). The proof of each mutant and a note of its result are kept in ``dv/mutants/equiv/<id>/``, and ``dv/mutants/equiv/prove.py <id>`` runs it from the repository root. A proof counts only if eqy proves every partition, or Yosys every matched pair, and ``make mutant-proofs`` reruns all of them. The first three take about 40 minutes on 8 cores. M071 and M073, in the tracking step of ks_cal_track, are proved with eqy in the same way on the module alone, each in about 2 minutes on one job (all 184 partitions). M071 widens a generate loop past the array it writes, which the checker's front end refuses by default, so its mutated side is read with that check off (``dv/mutants/equiv/M071/README.rst``). The same configuration failed on the non-equivalent fault of row M069, as recorded in ``dv/mutants/equiv/M073/README.rst``.

.. list-table::
   :header-rows: 1
   :widths: 8 62 30

   * - id
     - reason
     - proof
   * - M018
     - The reset value of ``base_high_next_r`` in ks_front_post reaches the ring addresses only in the first two cycles after a reset, and no completion write can be issued before CQ_ENABLE is set in the fourth.
     - On ks_front_end, with both sides starting from their state after one reset cycle. abc pdr proves 1,803 partitions in 16 minutes on 2 jobs.
   * - M020
     - The extra loop iteration in ks_slot_alloc writes only to elements outside its arrays.
     - The sat strategy proves 2,597 partitions in 17 minutes on 2 jobs.
   * - M021
     - The extra popcount instance in ks_ingest_syndrome drives an element outside its array, so its output reaches nothing.
     - The sat strategy proves 7,196 partitions in 21 minutes on 2 jobs.
   * - M047
     - The extra loop iteration in ks_dec_slice reads and writes only outside its vectors.
     - The sat strategy proves 1,470 partitions in 10 minutes on 2 jobs, on the register-file wrapper that packs two entries to a word (1,501 in about 21 minutes on 3 jobs before it).
   * - M060
     - The code table's operation registers are read only in the states after an access, in which the register bus holds the request and the image address does not change, so loading them in every cycle without an access gives them the same values.
     - On the code table inside an environment that holds each request until its acknowledge, with the RAMs as ports. Yosys's equivalence passes prove 2,797 matched pairs in 15 s.

M047's proof compares ks_dec_slice with its mutated copy, with ports, registers and memories matched by name. With each register in a partition of its own, the slice gave about 18,000 partitions, too many for the machine the proof was run on, so the matched nets are collected into one partition. eqy then proved all 1,501 partitions in about 21 minutes on 3 jobs.

``make mutant-proofs JOBS=2`` was run as a whole on the release RTL, on a machine whose other cores ran layouts and simulations, and proved all five mutants equivalent, every partition of each eqy proof and every matched pair of M060's, in 68 minutes of wall time. The times in the table above are from that run. M020 and M021 have more partitions than in the earlier runs below, which were made on earlier forms of the allocator and the syndrome accumulator.

``make mutant-proofs JOBS=2`` was rerun before M047 was added, with two jobs on a machine shared with other work, and proved the first three again with every partition. It took 2 hours 13 minutes in all.

``make mutant-proofs JOBS=2`` was rerun on the RTL before the register slave, with two jobs on a machine shared with other work, and proved all three again with every partition. It took 2 hours 13 minutes in all.

The register slave left the modules that these proofs read unchanged, and only added its file to the common file list, which none of them instantiates, so the proofs were not run again. While the slave first answered the front end's own region, the proof of M018 was run once on ks_front_end in that state (``dv/mutants/equiv/prove.py --jobs 2 M018``) and failed on two of 1,802 partitions, those of the AW register slice in the completion posting. Region 0x0 now answers through the slave again, and the proof keeps the slave's request register (``csr.req_valid_r``) unmatched as well, so that its reset value stays inside the partitions with those of the other registers that delay the first write of CQ_ENABLE. With that, eqy proves all 1,803 partitions on the current RTL, in which posting counts the entries held across a move of the completion ring (``dv/mutants/equiv/prove.py --jobs 2 M018``, 16 minutes of wall time and 25 minutes in the proof processes).

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - id
     - partitions proved
     - time with two jobs
   * - M018
     - 1,799 of 1,799
     - 63 minutes
   * - M020
     - 2,219 of 2,219
     - 1 hour 44 minutes
   * - M021
     - 7,192 of 7,192
     - 63 minutes

M040 writes the check state of a layer at every edge of the layer instead of at its hand-off. The last write of the layer holds the final state, and the row is not read again before it, so the decode is unchanged. M043 loads the old check state of the slice at every edge instead of at the layer's first, from the RAM output, which still holds the row read at the first edge. Both first survived tb_dec_core. The slice now asserts that a check-state write carries the state of the write-phase register (a_check_write_at_handoff) and that the old check state is taken from the RAM only in the cycle after its read (a_old_state_fresh), and each assertion fails on its mutant.

M042 lets a load of one buffer move the other buffer from free to loading. Free and loading behave alike, and the buffer states drive only assertions, so it first survived tb_dec_core. The testbench now follows the free and loading states of each buffer from the port events of the core's buffer table and compares them with the spine's state, which kills it.

The M020 row is from a run of its proof alone (``dv/mutants/equiv/prove.py --jobs 2 M020``) on the allocator that registers its write check, on a machine shared with other work. Nearly all of its time went to the partition that holds the mutated loop. The run before, after the allocator's packet end was guarded, proved 2,215 of 2,215 partitions in 68 minutes, and before that change it proved 2,147 of 2,147 in 56 minutes.

M036 changes the reset value of ``column_valid_r`` in ks_cal_count from 0 to 1. The register is reloaded from ``group_valid_r`` in every cycle outside reset, so it differs only in the first cycle after reset, and the frame counts it adds into are cleared at the start of every claimed frame. It first survived tb_calib. The counting pipeline of ks_cal_count must be idle in the first cycle after reset, so that a frame can be claimed at the first dispatch after reset, and the assertion a_idle_after_reset now states this. It fails on the mutant in tb_calib's resets, which kills it.
