// ============================================================================
// coverage.vlt  Code coverage limited to the design
// ============================================================================
`verilator_config

// Testbench and bound checkers
// Their line and branch points are not counted. Their cover properties and
// covergroups are kept, because coverage_off leaves user points alone.
coverage_off -file "dv/*"
coverage_off -file "rtl/*_assert.sv"

// Constant functions
// They run only while parameters are worked out, so the simulator counts
// their lines as never executed.
coverage_off -file "rtl/common/pag_secded_enc.sv" -lines 15-23    // check-bit matrix
coverage_off -file "rtl/common/pag_secded_dec.sv" -lines 18-26    // check-bit matrix
coverage_off -file "rtl/common/pag_ram_sp.sv" -lines 50-106       // macro choice and slicing
coverage_off -file "rtl/common/pag_ram_tp.sv" -lines 55-109       // macro choice and slicing
coverage_off -file "rtl/refstore/pag_refstore.sv" -lines 50-62    // correctable syndromes

// Default arms that the enum cannot reach
coverage_off -file "rtl/seq/pag_seq.sv" -lines 249-250            // 2-bit event kind, three values with arms of their own
coverage_off -file "rtl/link/pag_link_pack.sv" -lines 324         // 2-bit word kind, three values with arms of their own
coverage_off -file "rtl/ingest/pag_ingest_parse.sv" -lines 168    // 2-bit beat kind, four values with arms of their own
coverage_off -file "rtl/ingest/pag_ingest_parse.sv" -lines 299    // 2-bit beat kind, four values with arms of their own
coverage_off -file "rtl/ingest/pag_ingest_parse.sv" -lines 336-338  // 2-bit parse state, three values with arms of their own

// Arms that end in a return
// An if arm that ends in a return is never counted by the simulator
// (5.052), although the block around it counts more entries than the other
// arms.
coverage_off -file "rtl/mode/pag_mode.sv" -lines 70               // slice bound at level 0, taken by the mode test
coverage_off -file "rtl/mon/pag_mon_log.sv" -lines 54-55          // idle request, taken by every idle cycle
coverage_off -file "rtl/enc/pag_enc.sv" -lines 42-47              // hidden clamp to 0..255, taken by cp_hidden_clamp
coverage_off -file "rtl/enc/pag_enc.sv" -lines 52-57              // latent saturation to 8 bits
coverage_off -file "rtl/dec/pag_dec.sv" -lines 68-73              // hidden clamp to 0..255, taken by cp_hidden_clamp
coverage_off -file "rtl/dec/pag_dec.sv" -lines 81-86              // error saturation to 11 bits
coverage_off -file "rtl/dec/pag_dec.sv" -lines 91-96              // index clamp to 0..767
coverage_off -file "rtl/blockscan/pag_blockscan.sv" -lines 44-51  // compander segments, each checked by ingest_blockscan
