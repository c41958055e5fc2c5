module jg_cmp_hash
  import jg_cmp_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  inbuf_t                      inbuf_i,
    input  logic                        issue_i,
    input  logic                        issue_slot_i,
    input  logic                        issue_restart_i,
    input  logic        [   ChunkW-1:0] issue_chunk_i,
    output logic        [InflightW-1:0] inflight_o,
    output logic                        info_valid_o,
    output chunk_info_t                 info_o
);

  localparam int unsigned WindowBytes = 2 * WordBytes;

  typedef logic [WindowBytes-1:0][7:0] window_t;
  typedef logic [KeyBytes-1:0][7:0] key_t;

  // each byte rotated by its own amount, so permuted bytes hash apart
  function automatic logic [HashW-1:0] hash4(logic [3:0][7:0] bytes);
    logic [  HashW-1:0] value;
    logic [2*HashW-1:0] wide;
    value = '0;
    for (int i = 0; i < 4; i++) begin
      wide  = (2 * HashW)'(bytes[i]) << ((3 * i + 2 * i * i) % HashW);
      value = value ^ wide[HashW-1:0] ^ wide[2*HashW-1:HashW];
    end
    return value;
  endfunction

  function automatic logic [3:0] leading_equal(key_t a, key_t b);
    logic [3:0] count;
    logic       run;
    count = '0;
    run   = 1'b1;
    for (int t = 0; t < KeyBytes; t++) begin
      run = run && (a[t] == b[t]);
      if (run) begin
        count = count + 4'd1;
      end
    end
    return count;
  endfunction

  // window stage
  logic                 win_valid_q;
  logic                 win_slot_q;
  logic                 win_restart_q;
  logic    [ChunkW-1:0] win_chunk_q;
  window_t              win_window_q;
  window_t              window;

  assign window[WordBytes-1:0] = inbuf_i[issue_slot_i][issue_chunk_i];
  assign window[WindowBytes-1:WordBytes] =
      (issue_chunk_i == ChunkW'(LastChunk)) ? '0 : inbuf_i[issue_slot_i][issue_chunk_i+1'b1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_valid_q <= 1'b0;
    end else begin
      win_valid_q <= issue_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      win_slot_q    <= issue_slot_i;
      win_restart_q <= issue_restart_i;
      win_chunk_q   <= issue_chunk_i;
      win_window_q  <= window;
    end
  end

  // hash stage
  logic    [WordBytes-1:0][HashW-1:0] hash;
  logic    [WordBytes-1:0]            insert_ok;
  logic                               hash_valid_q;
  logic                               hash_slot_q;
  logic                               hash_restart_q;
  logic    [   ChunkW-1:0]            hash_chunk_q;
  window_t                            hash_window_q;
  logic    [WordBytes-1:0][HashW-1:0] hash_q;
  logic    [WordBytes-1:0]            insert_ok_q;
  logic    [WordBytes-1:0]            granted;
  logic    [WordBytes-1:0]            granted_q;

  for (genvar j = 0; j < WordBytes; j++) begin : g_hash
    assign hash[j] = hash4(win_window_q[j+:4]);
    assign insert_ok[j] = ({win_chunk_q, 3'(j)} <= OffW'(MatchStartMax));
  end

  // a position gets the table candidate when the lowest position of its bank has the same hash,
  // which is decided here from the hashes alone to keep the bank stage short
  always_comb begin
    for (int j = 0; j < WordBytes; j++) begin
      granted[j] = insert_ok[j];
      for (int i = j - 1; i >= 0; i--) begin
        if (insert_ok[i] && (hash[i][BankW-1:0] == hash[j][BankW-1:0])) begin
          granted[j] = insert_ok[j] && (hash[i] == hash[j]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hash_valid_q <= 1'b0;
    end else begin
      hash_valid_q <= win_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (win_valid_q) begin
      hash_slot_q    <= win_slot_q;
      hash_restart_q <= win_restart_q;
      hash_chunk_q   <= win_chunk_q;
      hash_window_q  <= win_window_q;
      hash_q         <= hash;
      insert_ok_q    <= insert_ok;
      granted_q      <= granted;
    end
  end

  // bank stage
  // the lowest position reads a bank and the highest writes it, and positions with the same hash
  // share the read
  logic [HashBanks-1:0]      bank_rd;
  logic [HashBanks-1:0][2:0] bank_rd_sel;
  logic [HashBanks-1:0]      bank_wr;
  logic [HashBanks-1:0][2:0] bank_wr_sel;

  always_comb begin
    bank_rd     = '0;
    bank_rd_sel = '0;
    bank_wr     = '0;
    bank_wr_sel = '0;
    for (int b = 0; b < HashBanks; b++) begin
      for (int j = WordBytes - 1; j >= 0; j--) begin
        if (insert_ok_q[j] && (hash_q[j][BankW-1:0] == BankW'(b))) begin
          bank_rd[b]     = 1'b1;
          bank_rd_sel[b] = 3'(j);
        end
      end
      for (int j = 0; j < WordBytes; j++) begin
        if (insert_ok_q[j] && (hash_q[j][BankW-1:0] == BankW'(b))) begin
          bank_wr[b]     = 1'b1;
          bank_wr_sel[b] = 3'(j);
        end
      end
    end
  end

  logic                                port_valid_q;
  logic                                port_slot_q;
  logic                                port_restart_q;
  logic    [   ChunkW-1:0]             port_chunk_q;
  window_t                             port_window_q;
  logic    [WordBytes-1:0][ HashW-1:0] port_hash_q;
  logic    [WordBytes-1:0]             port_granted_q;
  logic    [HashBanks-1:0]             port_re_q;
  logic    [HashBanks-1:0][  RowW-1:0] port_raddr_q;
  logic    [HashBanks-1:0]             port_we_q;
  logic    [HashBanks-1:0][  RowW-1:0] port_waddr_q;
  logic    [HashBanks-1:0][EntryW-1:0] port_wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_valid_q <= 1'b0;
      port_re_q    <= '0;
      port_we_q    <= '0;
    end else begin
      port_valid_q <= hash_valid_q;
      port_re_q    <= hash_valid_q ? bank_rd : '0;
      port_we_q    <= hash_valid_q ? bank_wr : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hash_valid_q) begin
      port_slot_q    <= hash_slot_q;
      port_restart_q <= hash_restart_q;
      port_chunk_q   <= hash_chunk_q;
      port_window_q  <= hash_window_q;
      port_hash_q    <= hash_q;
      port_granted_q <= granted_q;
      for (int b = 0; b < HashBanks; b++) begin
        port_raddr_q[b] <= hash_q[bank_rd_sel[b]][HashW-1:BankW];
        port_waddr_q[b] <= hash_q[bank_wr_sel[b]][HashW-1:BankW];
        port_wdata_q[b] <= {
          {hash_chunk_q, bank_wr_sel[b]}, hash_window_q[bank_wr_sel[b]+:KeyBytes]
        };
      end
    end
  end

  // one flag per bank row marks the rows written in this granule, and the first chunk of a
  // granule clears the flags instead of the table
  logic [HashBanks-1:0][HashRows-1:0] seen_q;
  logic [HashBanks-1:0]               bank_seen;
  logic                               fresh;

  assign fresh = (port_chunk_q == '0);

  for (genvar b = 0; b < HashBanks; b++) begin : g_seen
    assign bank_seen[b] = !fresh && seen_q[b][port_raddr_q[b]];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        seen_q[b] <= '0;
      end else if (port_valid_q) begin
        for (int r = 0; r < HashRows; r++) begin
          seen_q[b][r] <= (seen_q[b][r] && !fresh) ||
              (port_we_q[b] && (port_waddr_q[b] == RowW'(r)));
        end
      end
    end
  end

  logic [HashBanks-1:0][EntryW-1:0] bank_rdata;

  for (genvar b = 0; b < HashBanks; b++) begin : g_bank
    jg_ram_1r1w #(
        .Depth(HashRows),
        .Width(EntryW)
    ) u_bank (
        .clk_i  (clk_i),
        .re_i   (port_re_q[b]),
        .raddr_i(port_raddr_q[b]),
        .rdata_o(bank_rdata[b]),
        .we_i   (port_we_q[b]),
        .waddr_i(port_waddr_q[b]),
        .wdata_i(port_wdata_q[b])
    );
  end

  // two stages while the banks read
  logic                               s1_valid_q;
  logic                               s1_slot_q;
  logic                               s1_restart_q;
  logic    [   ChunkW-1:0]            s1_chunk_q;
  window_t                            s1_window_q;
  logic    [WordBytes-1:0][HashW-1:0] s1_hash_q;
  logic    [WordBytes-1:0]            s1_granted_q;
  logic    [HashBanks-1:0]            s1_seen_q;
  logic                               s2_valid_q;
  logic                               s2_slot_q;
  logic                               s2_restart_q;
  logic    [   ChunkW-1:0]            s2_chunk_q;
  window_t                            s2_window_q;
  logic    [WordBytes-1:0][HashW-1:0] s2_hash_q;
  logic    [WordBytes-1:0]            s2_granted_q;
  logic    [HashBanks-1:0]            s2_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= port_valid_q;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (port_valid_q) begin
      s1_slot_q    <= port_slot_q;
      s1_restart_q <= port_restart_q;
      s1_chunk_q   <= port_chunk_q;
      s1_window_q  <= port_window_q;
      s1_hash_q    <= port_hash_q;
      s1_granted_q <= port_granted_q;
      s1_seen_q    <= bank_seen;
    end
    if (s1_valid_q) begin
      s2_slot_q    <= s1_slot_q;
      s2_restart_q <= s1_restart_q;
      s2_chunk_q   <= s1_chunk_q;
      s2_window_q  <= s1_window_q;
      s2_hash_q    <= s1_hash_q;
      s2_granted_q <= s1_granted_q;
      s2_seen_q    <= s1_seen_q;
    end
  end

  // matches against earlier positions of the same chunk, and the room left before the block end,
  // are worked out while the banks read
  logic [WordBytes-1:0]      near_ok;
  logic [WordBytes-1:0][2:0] near_dist;
  logic [WordBytes-1:0][3:0] near_len;
  logic [WordBytes-1:0][3:0] room;
  logic [WordBytes-1:0]      start_ok;
  logic [WordBytes-1:0]      s2_near_ok_q;
  logic [WordBytes-1:0][2:0] s2_near_dist_q;
  logic [WordBytes-1:0][3:0] s2_near_len_q;
  logic [WordBytes-1:0][3:0] s2_room_q;
  logic [WordBytes-1:0]      s2_start_ok_q;

  always_comb begin
    for (int j = 0; j < WordBytes; j++) begin
      logic [OffW-1:0] here;
      logic [OffW-1:0] left;
      key_t            current;
      logic [WordBytes-1:0][3:0] length;

      here         = {s1_chunk_q, 3'(j)};
      current      = s1_window_q[j+:KeyBytes];

      // every earlier position of this chunk is compared directly, longest then nearest wins
      for (int i = 0; i < WordBytes; i++) begin
        length[i] = (i < j) ? leading_equal(s1_window_q[i+:KeyBytes], current) : '0;
      end
      near_ok[j]   = (j > 0);
      near_dist[j] = '0;
      near_len[j]  = '0;
      for (int i = 0; i < j; i++) begin
        logic wins;
        wins = 1'b1;
        for (int k = 0; k < j; k++) begin
          if ((k < i) && (length[k] > length[i])) begin
            wins = 1'b0;
          end
          if ((k > i) && (length[k] >= length[i])) begin
            wins = 1'b0;
          end
        end
        if (wins) begin
          near_dist[j] = near_dist[j] | 3'(j - i);
          near_len[j]  = near_len[j] | length[i];
        end
      end

      start_ok[j] = (here <= OffW'(MatchStartMax));
      left        = OffW'(MatchEndMax) - here;
      room[j]     = (left > OffW'(KeyBytes)) ? 4'(KeyBytes) : left[3:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_near_ok_q   <= near_ok;
      s2_near_dist_q <= near_dist;
      s2_near_len_q  <= near_len;
      s2_room_q      <= room;
      s2_start_ok_q  <= start_ok;
    end
  end

  // candidate choice and match length up to the key size
  cand_t [WordBytes-1:0] cand;

  always_comb begin
    for (int j = 0; j < WordBytes; j++) begin
      logic [EntryW-1:0] entry;
      logic [  OffW-1:0] here;
      logic [  OffW-1:0] table_pos;
      logic [       3:0] table_len;
      logic              table_ok;
      logic [       3:0] best_len;
      logic [  OffW-1:0] best_off;

      here      = {s2_chunk_q, 3'(j)};
      entry     = bank_rdata[s2_hash_q[j][BankW-1:0]];
      table_pos = entry[EntryW-1-:OffW];
      table_ok  = s2_granted_q[j] && s2_seen_q[s2_hash_q[j][BankW-1:0]] && (table_pos < here);
      table_len = leading_equal(entry[8*KeyBytes-1:0], s2_window_q[j+:KeyBytes]);

      best_len  = '0;
      best_off  = '0;
      if (table_ok) begin
        best_len = table_len;
        best_off = here - table_pos;
      end
      if (s2_near_ok_q[j] && (s2_near_len_q[j] >= best_len)) begin
        best_len = s2_near_len_q[j];
        best_off = OffW'(s2_near_dist_q[j]);
      end

      if (s2_start_ok_q[j] && (s2_room_q[j] < best_len)) begin
        best_len = s2_room_q[j];
      end

      cand[j].valid = s2_start_ok_q[j] && (best_len >= 4'(MinMatch));
      cand[j].len   = best_len;
      cand[j].off   = best_off;
    end
  end

  logic out_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      info_o.slot    <= s2_slot_q;
      info_o.restart <= s2_restart_q;
      info_o.chunk   <= s2_chunk_q;
      info_o.cand    <= cand;
    end
  end

  assign info_valid_o = out_valid_q;
  assign inflight_o = InflightW'(win_valid_q) + InflightW'(hash_valid_q) + InflightW'(port_valid_q) +
      InflightW'(s1_valid_q) + InflightW'(s2_valid_q) + InflightW'(out_valid_q);

`ifndef SYNTHESIS
  a_match_in_rules :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    info_valid_o |-> (info_o.cand[0].valid -> info_o.cand[0].len <= 4'(KeyBytes)));
`endif

endmodule
