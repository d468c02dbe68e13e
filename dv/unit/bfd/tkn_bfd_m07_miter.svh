// Miter invariants of mutant M07

// Sequence the gold decoder
assert (u_gold.bfd_state_q <= 3'd4);
assert (u_gold.bfd_valid_s0 == (u_gold.bfd_state_q == 3'd1));
assert (u_gold.bfd_busy_q == (u_gold.bfd_state_q != 3'd0));
assert (!(u_gold.bfd_state_q == 3'd0 || u_gold.bfd_state_q == 3'd4) || !(u_gold.bfd_valid_s1 || u_gold.bfd_valid_s2 || u_gold.bfd_valid_s3 || u_gold.bfd_valid_s4 || u_gold.bfd_valid_s5 || u_gold.bfd_valid_s6 || u_gold.bfd_valid_s7 || u_gold.bfd_valid_s8));
assert (!(u_gold.bfd_valid_s1 || u_gold.bfd_valid_s2 || u_gold.bfd_valid_s3) || (u_gold.bfd_busy_q && !u_gold.u_loop.g_write[0].u_row.bfd_load_q && !u_gold.u_loop.g_write[0].u_row.bfd_clear_q));
assert (!((|u_gold.bfd_need_same_s3) || (|u_gold.bfd_need_diff_s3) || u_gold.bfd_sweep_s3 || u_gold.bfd_fold_s3) || u_gold.bfd_valid_s3);

// Load and clear every syndrome row together
assert (u_gold.u_loop.g_write[1].u_row.bfd_load_q == u_gold.u_loop.g_write[0].u_row.bfd_load_q && u_gold.u_loop.g_write[1].u_row.bfd_clear_q == u_gold.u_loop.g_write[0].u_row.bfd_clear_q);
assert (u_gold.u_loop.g_write[2].u_row.bfd_load_q == u_gold.u_loop.g_write[0].u_row.bfd_load_q && u_gold.u_loop.g_write[2].u_row.bfd_clear_q == u_gold.u_loop.g_write[0].u_row.bfd_clear_q);
assert (u_gold.u_loop.g_write[3].u_row.bfd_load_q == u_gold.u_loop.g_write[0].u_row.bfd_load_q && u_gold.u_loop.g_write[3].u_row.bfd_clear_q == u_gold.u_loop.g_write[0].u_row.bfd_clear_q);
assert (u_gold.u_loop.g_write[4].u_row.bfd_load_q == u_gold.u_loop.g_write[0].u_row.bfd_load_q && u_gold.u_loop.g_write[4].u_row.bfd_clear_q == u_gold.u_loop.g_write[0].u_row.bfd_clear_q);
assert (u_gold.u_loop.g_write[5].u_row.bfd_load_q == u_gold.u_loop.g_write[0].u_row.bfd_load_q && u_gold.u_loop.g_write[5].u_row.bfd_clear_q == u_gold.u_loop.g_write[0].u_row.bfd_clear_q);
assert (u_gold.u_loop.g_write[6].u_row.bfd_load_q == u_gold.u_loop.g_write[0].u_row.bfd_load_q && u_gold.u_loop.g_write[6].u_row.bfd_clear_q == u_gold.u_loop.g_write[0].u_row.bfd_clear_q);
assert (u_gold.u_loop.g_write[7].u_row.bfd_load_q == u_gold.u_loop.g_write[0].u_row.bfd_load_q && u_gold.u_loop.g_write[7].u_row.bfd_clear_q == u_gold.u_loop.g_write[0].u_row.bfd_clear_q);
assert (u_gold.u_loop.g_write[8].u_row.bfd_load_q == u_gold.u_loop.g_write[0].u_row.bfd_load_q && u_gold.u_loop.g_write[8].u_row.bfd_clear_q == u_gold.u_loop.g_write[0].u_row.bfd_clear_q);
assert (u_gold.u_loop.g_write[9].u_row.bfd_load_q == u_gold.u_loop.g_write[0].u_row.bfd_load_q && u_gold.u_loop.g_write[9].u_row.bfd_clear_q == u_gold.u_loop.g_write[0].u_row.bfd_clear_q);
assert (u_gold.u_loop.g_write[10].u_row.bfd_load_q == u_gold.u_loop.g_write[0].u_row.bfd_load_q && u_gold.u_loop.g_write[10].u_row.bfd_clear_q == u_gold.u_loop.g_write[0].u_row.bfd_clear_q);
assert (u_gold.u_loop.g_write[11].u_row.bfd_load_q == u_gold.u_loop.g_write[0].u_row.bfd_load_q && u_gold.u_loop.g_write[11].u_row.bfd_clear_q == u_gold.u_loop.g_write[0].u_row.bfd_clear_q);
assert (u_gold.u_loop.g_write[12].u_row.bfd_load_q == u_gold.u_loop.g_write[0].u_row.bfd_load_q && u_gold.u_loop.g_write[12].u_row.bfd_clear_q == u_gold.u_loop.g_write[0].u_row.bfd_clear_q);
assert (u_gold.u_loop.g_write[13].u_row.bfd_load_q == u_gold.u_loop.g_write[0].u_row.bfd_load_q && u_gold.u_loop.g_write[13].u_row.bfd_clear_q == u_gold.u_loop.g_write[0].u_row.bfd_clear_q);
assert (u_gold.u_loop.g_write[14].u_row.bfd_load_q == u_gold.u_loop.g_write[0].u_row.bfd_load_q && u_gold.u_loop.g_write[14].u_row.bfd_clear_q == u_gold.u_loop.g_write[0].u_row.bfd_clear_q);

// Agree on the selects while busy and on the rows once loaded
assert (!u_gold.bfd_busy_q || u_gold.bfd_sel_s3 == u_gate.bfd_sel_s3);
assert (!(u_gold.bfd_busy_q && !u_gold.u_loop.g_write[0].u_row.bfd_load_q && !u_gold.u_loop.g_write[0].u_row.bfd_clear_q) || u_gold.u_loop.bfd_syn_q == u_gate.u_loop.bfd_syn_q);

// Agree on every count code that a flip lets through
assert (u_gold.u_count.g_count[1].masked == u_gate.u_count.g_count[1].masked);
assert (u_gold.u_count.g_count[2].masked == u_gate.u_count.g_count[2].masked);
assert (u_gold.u_count.g_count[3].masked == u_gate.u_count.g_count[3].masked);
