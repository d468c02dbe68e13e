// Miter invariants of mutant M04

// Count the skid buffer entries
assert (u_gold.ing_skid_count_q <= 2'd2);
assert (u_gold.ing_skid_wr_q == (u_gold.ing_skid_rd_q ^ u_gold.ing_skid_count_q[0]));

// Agree on the skid buffer entries that hold a beat
assert (u_gold.ing_skid_count_q == 2'd0 || u_gold.ing_skid_q[u_gold.ing_skid_rd_q] == u_gate.ing_skid_q[u_gold.ing_skid_rd_q]);
assert (u_gold.ing_skid_count_q != 2'd2 || u_gold.ing_skid_q[!u_gold.ing_skid_rd_q] == u_gate.ing_skid_q[!u_gold.ing_skid_rd_q]);
