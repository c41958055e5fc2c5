  // table-line reads by line, counted at the address handshake
  int unsigned slot_line_reads[bit [29:0]];

  always @(posedge clk) begin
    for (int c = 0; c < Channels; c++) begin
      bit [35:0] addr;
      addr = ar_global_addr(c);
      if (rst_n && m_arvalid[c] && m_arready[c] && u_dram.in_table(addr)) begin
        if (slot_line_reads.exists(addr[35:6])) slot_line_reads[addr[35:6]]++;
        else slot_line_reads[addr[35:6]] = 1;
      end
    end
  end

  function automatic int unsigned line_reads(bit [26:0] g);
    return slot_line_reads.exists(table_line(g)) ? slot_line_reads[table_line(g)] : 0;
  endfunction

  // four ways of the set of g refused as in refuse_set, and the spare line refused after them
  task automatic slot_stuck_set(bit [26:0] g, ref bit [26:0] grans[$]);
    bit [26:0] spare;
    table_setup(g);
    for (int k = 0; k < 4; k++) grans.push_back(table_conflict(g, k));
    store_in_dram(grans, KindText);
    refuse_set(g);
    spare = table_conflict(g, 5);
    grans.push_back(spare);
    table_update_at_risk(spare);
    u_dram.wr_err[table_sector(spare)] = RespSlverr;
    wr_granule(spare, gen_granule(KindTrivial), 8'h55);
    drain(100000, "writes of the spare line's granule");
    run_cmd(OpFlush, 400000, 1);
    run_cmd(OpFlush, 400000, 1);
    reg_wr(RegErrStatus, 32'h8000_000f);
  endtask

  // FLUSH writes g back, and its table line fails every read from the first data write on. The
  // write-back reads the entry before it writes data, so only the line read of the update fails.
  task automatic slot_keep_failed(bit [26:0] g);
    bit done;
    bit armed;
    done = 0;
    armed = 0;
    fork
      begin
        run_cmd(OpFlush, 400000, 1);
        done = 1;
      end
      begin
        do @(posedge clk); while (!done && !dram_aw_data_taken());
        if (!done) begin
          u_dram.rd_err[table_sector(g)] = RespSlverr;
          armed = 1;
        end
      end
    join
    if (!armed) fail($sformatf("FLUSH wrote no data of granule %h", g));
  endtask

  // DRAM holds the update of g with the poison bit, and zero entries beside it
  task automatic slot_check_line(bit [26:0] g, string where);
    bit [127:0] entry;
    granule_t got;
    string why;
    entry = read_entry(g);
    if (!entry[125]) fail($sformatf("%s: entry of granule %h stored without the poison bit (%h)", where, g, entry));
    entry[125] = 1'b0;
    why = decode_entry(g, entry, ref_granule(g), 1, got);
    if (why != "") fail($sformatf("%s: entry of granule %h: %s", where, g, why));
    for (int e = 0; e < 4; e++) begin
      bit [26:0] other;
      other = (g & ~27'h3) | 27'(e);
      if (other != g && read_entry(other) != 0)
        fail($sformatf("%s: granule %h beside the update holds %h", where, other, read_entry(other)));
    end
  endtask

  task automatic slot_final(bit [26:0] grans[$], bit [26:0] kept[$], string where);
    foreach (kept[i]) begin
      resp_any_g.delete(kept[i]);
      poison_any.delete(kept[i]);
      poisoned[kept[i]] = 1;
    end
    u_dram.wr_err.delete();
    u_dram.rd_err.delete();
    run_cmd(OpFlush, 400000, 1);
    run_cmd(OpInvalidate, 400000, 1);
    reg_wr(RegErrStatus, 32'h8000_000f);
    rd_line(kept[0], 4, 8'h70);
    drain(100000, "read of a poisoned granule");
    check_err(4'd3, {kept[0], 10'b0}, {where, ", read of a poisoned granule"});
    table_final_check(grans, where);
    foreach (kept[i]) slot_check_line(kept[i], where);
  endtask

  // one slot is completed by the fill of a read, the other by the refill of FLUSH
  task automatic test_stt_slot_refill();
    bit [26:0] g;
    bit [26:0] grans[$];
    bit [26:0] kept[$];
    bit [26:0] read_g;
    bit [26:0] refill_g;
    int unsigned reads;
    int unsigned writes;
    g = 27'd24;
    slot_stuck_set(g, grans);
    read_g = table_conflict(g, 6) + 1;
    refill_g = table_conflict(g, 7) + 2;

    // update kept beside unknown entries
    grans.push_back(read_g);
    kept.push_back(read_g);
    table_update_at_risk(read_g);
    wr_granule(read_g, gen_granule(KindText), 8'h60);
    drain(100000, "writes of the first kept granule");
    slot_keep_failed(read_g);
    check_table_err(4'd5, read_g, "update whose line read failed twice");
    u_dram.rd_err.delete(table_sector(read_g));

    // read of another entry completes the slot
    reads = line_reads(read_g);
    rd_line(table_conflict(g, 6) + 3, 5, 8'h61);
    drain(100000, "read beside the slot");
    if (line_reads(read_g) - reads != 1)
      fail($sformatf("%0d reads of the line for the read beside the slot, expected 1", line_reads(read_g) - reads));

    // the complete slot is written without a read, the second stays while its line fails
    grans.push_back(refill_g);
    kept.push_back(refill_g);
    table_update_at_risk(refill_g);
    wr_granule(refill_g, gen_granule(KindText), 8'h62);
    drain(100000, "writes of the second kept granule");
    reads = line_reads(read_g);
    writes = sector_writes(table_sector(read_g));
    slot_keep_failed(refill_g);
    check_table_err(4'd5, refill_g, "second update whose line read failed twice");
    if (line_reads(read_g) != reads) fail("FLUSH read the line of a complete slot");
    if (sector_writes(table_sector(read_g)) - writes != 1)
      fail($sformatf("complete slot written %0d times, expected once", sector_writes(table_sector(read_g)) - writes));
    slot_check_line(read_g, "complete slot after FLUSH");

    // FLUSH reads the line of the incomplete slot once, then writes it
    u_dram.rd_err.delete(table_sector(refill_g));
    reads = line_reads(refill_g);
    writes = sector_writes(table_sector(refill_g));
    run_cmd(OpFlush, 400000, 1);
    reads = line_reads(refill_g) - reads;
    writes = sector_writes(table_sector(refill_g)) - writes;
    if (reads != 1) fail($sformatf("line of the incomplete slot read %0d times by FLUSH, expected 1", reads));
    if (writes != 1) fail($sformatf("refilled slot written %0d times, expected once", writes));
    slot_check_line(refill_g, "refilled slot after FLUSH");

    slot_final(grans, kept, "after the refilled slots");
    pass($sformatf("cfg %s, two kept entries poisoned in DRAM, open slot read once and written once by FLUSH, %0d cycles",
                   CfgName, cycle));
  endtask

  // a refused slot moves its update into a way that FLUSH has cleaned
  task automatic test_stt_slot_merge();
    bit [26:0] g;
    bit [26:0] grans[$];
    bit [26:0] kept[$];
    bit [26:0] kept_g;
    bit [31:0] status;
    int unsigned reads;
    int unsigned writes;
    g = 27'd24;
    slot_stuck_set(g, grans);
    kept_g = table_conflict(g, 6) + 1;

    // update of a bypassed line refused by DRAM
    grans.push_back(kept_g);
    kept.push_back(kept_g);
    table_update_at_risk(kept_g);
    u_dram.wr_err[table_sector(kept_g)] = RespSlverr;
    wr_granule(kept_g, gen_granule(KindTrivial), 8'h60);
    drain(100000, "writes of the kept granule");
    run_cmd(OpFlush, 400000, 1);
    check_table_err(4'd4, kept_g, "refused write of a line served without caching");

    // ways and spare line written, slot refused again
    for (int k = 0; k <= 5; k++) if (k != 4) u_dram.wr_err.delete(table_sector(table_conflict(g, k)));
    writes = sector_writes(table_sector(kept_g));
    run_cmd(OpFlush, 400000, 1);
    if (sector_writes(table_sector(kept_g)) == writes) fail("FLUSH did not write the refused slot");
    check_table_err(4'd4, kept_g, "slot written again by FLUSH");

    // read of another entry installs the line with the held update
    reads = line_reads(kept_g);
    rd_line(table_conflict(g, 6) + 3, 7, 8'h61);
    drain(100000, "read beside the slot");
    if (line_reads(kept_g) - reads != 1)
      fail($sformatf("%0d reads of the line for the read beside the slot, expected 1", line_reads(kept_g) - reads));

    // DRAM takes the line, and FLUSH writes it once from its way
    u_dram.wr_err.delete(table_sector(kept_g));
    reads = line_reads(kept_g);
    writes = sector_writes(table_sector(kept_g));
    run_cmd(OpFlush, 400000, 1);
    writes = sector_writes(table_sector(kept_g)) - writes;
    if (writes != 1) fail($sformatf("merged line written %0d times, expected once", writes));
    if (line_reads(kept_g) != reads) fail("FLUSH read the merged line again");
    reg_rd(RegErrStatus, status);
    if (status != 0) fail($sformatf("ERR_STATUS %08h after FLUSH with every write taken", status));
    slot_check_line(kept_g, "merged line after FLUSH");

    slot_final(grans, kept, "after the merged slot");
    pass($sformatf("cfg %s, kept entry poisoned in DRAM, merged line written once and not read again, %0d cycles",
                   CfgName, cycle));
  endtask

  task automatic run_slot_test(string bare, output bit found);
    found = 1'b1;
    case (bare)
      "stt_slot_refill": fork test_stt_slot_refill(); join
      "stt_slot_merge": fork test_stt_slot_merge(); join
      default: found = 1'b0;
    endcase
  endtask
