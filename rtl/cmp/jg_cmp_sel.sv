module jg_cmp_sel
  import jg_cmp_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  inbuf_t      inbuf_i,
    input  logic        info_valid_i,
    output logic        info_ready_o,
    input  chunk_info_t info_i,
    output logic        rec_valid_o,
    input  logic        rec_ready_i,
    output rec_t        rec_o,
    output logic        abort_o,
    output logic        abort_slot_o
);

  localparam int unsigned CountW = PosW + 2;

  // parse state carried from chunk to chunk
  logic [  PosW-1:0] lit_start_q;
  logic [  PosW-1:0] covered_q;
  logic              long_q;
  logic [  PosW-1:0] long_start_q;
  logic [  PosW-1:0] long_next_q;
  logic [  OffW-1:0] long_off_q;
  logic [  OffW-1:0] back_pos_q;
  logic [ChunkW-1:0] back_next_q;

  logic [  PosW-1:0] base;
  logic              first;
  logic              last;
  logic              take;

  assign base  = {1'b0, info_i.chunk, 3'b000};
  assign first = (info_i.chunk == '0);
  assign last  = (info_i.chunk == ChunkW'(LastChunk));

  logic [PosW-1:0] chunk_end;
  assign chunk_end = base + PosW'(WordBytes);

  // a granule cut short by the raw decision jumps to its last chunk, which starts afresh
  logic restart;

  assign restart = info_i.restart;

  // state as seen by this chunk
  logic [PosW-1:0] lit_start;
  logic [PosW-1:0] covered;
  logic            long_match;
  logic [PosW-1:0] long_start;
  logic [PosW-1:0] long_next;
  logic [OffW-1:0] long_off;

  always_comb begin
    if (restart) begin
      lit_start  = '0;
      covered    = '0;
      long_match = 1'b0;
      long_start = '0;
      long_next  = '0;
      long_off   = '0;
    end else begin
      lit_start  = lit_start_q;
      covered    = covered_q;
      long_match = long_q;
      long_start = long_start_q;
      long_next  = long_next_q;
      long_off   = long_off_q;
    end
  end

  // earlier bytes at the long match's offset
  logic [OffW-1:0] back_pos;
  logic [ChunkW-1:0] back_word;
  logic [2*WordBytes-1:0][7:0] back_pair;
  logic [WordBytes-1:0][7:0] back_bytes;
  logic [WordBytes-1:0][7:0] here_bytes;

  // the position behind the next chunk is kept in a register, so the fetch starts from a flop
  assign back_pos = back_pos_q;
  assign back_word = back_pos[OffW-1:3];
  assign back_pair[WordBytes-1:0] = inbuf_i[info_i.slot][back_word];
  assign back_pair[2*WordBytes-1:WordBytes] = inbuf_i[info_i.slot][back_next_q];
  assign back_bytes = back_pair[back_pos[2:0]+:WordBytes];
  assign here_bytes = inbuf_i[info_i.slot][info_i.chunk];

  // landing point of the greedy walk from each start, worked out from the candidates alone
  localparam int unsigned Starts = 2 * WordBytes;

  logic [Starts-1:0][3:0] first_from;
  logic [WordBytes-1:0][3:0] first_after;

  always_comb begin
    for (int start = 0; start < Starts; start++) begin
      first_from[start] = 4'(WordBytes);
      for (int j = WordBytes - 1; j >= start; j--) begin
        if (info_i.cand[j].valid) begin
          first_from[start] = 4'(j);
        end
      end
    end
  end

  logic [WordBytes-1:0][  OffW-1:0] next_back;
  logic [WordBytes-1:0][ChunkW-1:0] next_back_next;
  logic [WordBytes-1:0][  PosW-1:0] open_len;
  logic [WordBytes-1:0][       3:0] after;
  logic [WordBytes-1:0][  PosW-1:0] end_pos;

  for (genvar j = 0; j < WordBytes; j++) begin : g_after
    assign after[j] = 4'(j) + info_i.cand[j].len;
    assign end_pos[j] = base + PosW'(after[j]);
    assign first_after[j] = first_from[after[j]];
    assign next_back[j] = chunk_end[OffW-1:0] - info_i.cand[j].off;
    assign next_back_next[j] = next_back[j][OffW-1:3] + 1'b1;
    assign open_len[j] = base + PosW'(j) - lit_start;
  end

  // The greedy walk is worked out for every point where the long match can stop, for a long match
  // that goes on and for no long match, so that the compare of the long match only selects one.
  typedef struct packed {
    seq_t [ChunkSeqs-1:0] seq;
    logic [PosW-1:0]      lit_start;
    logic [PosW-1:0]      covered;
    logic                 long_match;
    logic [PosW-1:0]      long_start;
    logic [PosW-1:0]      long_next;
    logic [OffW-1:0]      long_off;
    logic [OffW-1:0]      back_pos;
    logic [ChunkW-1:0]    back_next;
  } walk_t;

  localparam int unsigned Continued = WordBytes;
  localparam int unsigned Plain = WordBytes + 1;
  localparam int unsigned Walks = WordBytes + 2;

  walk_t [Walks-1:0] walks;

  always_comb begin
    for (int v = 0; v < Walks; v++) begin
      seq_t        [ChunkSeqs-1:0] seq;
      logic        [     PosW-1:0] lit_start_n;
      logic        [     PosW-1:0] covered_n;
      logic        [          3:0] cursor;
      logic        [          3:0] pick;
      logic                        stopped;
      logic                        open;
      int unsigned                 count;

      seq                 = '0;
      count               = 0;
      stopped             = (v < WordBytes);
      lit_start_n         = lit_start;
      covered_n           = base;
      walks[v].long_match = long_match;
      walks[v].long_start = long_start;
      walks[v].long_next  = long_start + PosW'(KeyBytes);
      walks[v].long_off   = long_off;
      walks[v].back_pos   = back_pos_q + OffW'(WordBytes);
      walks[v].back_next  = back_next_q + 1'b1;
      cursor              = '0;

      if (stopped) begin
        seq[0].valid        = 1'b1;
        seq[0].has_match    = 1'b1;
        seq[0].lit_start    = lit_start;
        seq[0].lit_len      = long_start - lit_start;
        seq[0].off          = long_off;
        seq[0].match_len    = base + PosW'(v) - long_start;
        count               = 1;
        lit_start_n         = base + PosW'(v);
        covered_n           = base + PosW'(v);
        walks[v].long_match = 1'b0;
        cursor              = 4'(v);
      end else if (v == Continued) begin
        covered_n          = chunk_end;
        walks[v].long_next = chunk_end;
        cursor             = 4'(WordBytes);
      end else if (covered > base) begin
        covered_n = covered;
        cursor    = 4'(covered - base);
      end

      // closing literals; no match starts in the last chunk, so nothing is added after them
      if (last) begin
        seq[count].valid     = 1'b1;
        seq[count].has_match = 1'b0;
        seq[count].lit_start = lit_start_n;
        seq[count].lit_len   = PosW'(jg_pkg::GranuleBytes) - lit_start_n;
      end

      // at most two new matches fit in a chunk, the second starting at position 4 or later
      pick = (v == Continued) ? 4'(WordBytes) : first_from[cursor];
      open = 1'b1;
      for (int step = 0; step < 2; step++) begin
        if (open && !pick[3]) begin
          if (info_i.cand[pick[2:0]].len == 4'(KeyBytes)) begin
            walks[v].long_match = 1'b1;
            walks[v].long_start = base + PosW'(pick[2:0]);
            walks[v].long_next  = chunk_end + PosW'(pick[2:0]);
            walks[v].long_off   = info_i.cand[pick[2:0]].off;
            walks[v].back_pos   = next_back[pick[2:0]];
            walks[v].back_next  = next_back_next[pick[2:0]];
            open                = 1'b0;
          end else begin
            seq[count].valid = 1'b1;
            seq[count].has_match = 1'b1;
            seq[count].lit_start = lit_start_n;
            seq[count].lit_len   = ((step == 0) && !stopped) ? open_len[pick[2:0]] :
                PosW'(pick[2:0] - cursor[2:0]);
            seq[count].off = info_i.cand[pick[2:0]].off;
            seq[count].match_len = PosW'(info_i.cand[pick[2:0]].len);
            count = count + 1;
            lit_start_n = end_pos[pick[2:0]];
            covered_n = end_pos[pick[2:0]];
            cursor = after[pick[2:0]];
            pick = first_after[pick[2:0]];
          end
        end
      end

      walks[v].seq       = seq;
      walks[v].lit_start = lit_start_n;
      walks[v].covered   = covered_n;
    end
  end

  // the long match stops at the first byte that differs from the bytes at its offset, or at the
  // block end
  logic [3:0] from;
  logic       found;
  logic [2:0] stop_at;
  walk_t      chosen;

  assign from = 4'(long_next_q - base);

  always_comb begin
    found   = 1'b0;
    stop_at = '0;
    for (int j = WordBytes - 1; j >= 0; j--) begin
      if ((4'(j) >= from) &&
          ((here_bytes[j] != back_bytes[j]) || (base + PosW'(j) >= PosW'(MatchEndMax)))) begin
        found   = 1'b1;
        stop_at = 3'(j);
      end
    end
  end

  always_comb begin
    if (!long_match) begin
      chosen = walks[Plain];
    end else if (found) begin
      chosen = walks[stop_at];
    end else begin
      chosen = walks[Continued];
    end
  end

  // the chunk's sequences pass two skid registers, so that the ready of the parse comes from a
  // flop and the byte sums get a cycle of their own
  typedef struct packed {
    logic                 slot;
    logic                 first;
    logic                 last;
    seq_t [ChunkSeqs-1:0] seq;
    logic [PosW-1:0]      lit;
    logic                 long_match;
    logic [PosW-1:0]      long_start;
    logic [PosW-1:0]      chunk_end;
  } parsed_t;

  typedef struct packed {
    logic                 slot;
    logic                 first;
    logic                 last;
    seq_t [ChunkSeqs-1:0] seq;
    logic [CountW-1:0]    chunk_bytes;
    logic [CountW-1:0]    pending;
  } counted_t;

  parsed_t               parsed_in;
  parsed_t               parsed;
  logic                  parsed_valid;
  logic                  parsed_ready;
  counted_t              counted_in;
  counted_t              counted;
  logic                  counted_valid;
  logic     [CountW-1:0] bytes_q;
  logic                  aborted_q;
  logic                  advance;

  always_comb begin
    parsed_in            = '0;
    parsed_in.slot       = info_i.slot;
    parsed_in.first      = first;
    parsed_in.last       = last;
    parsed_in.seq        = chosen.seq;
    parsed_in.lit        = chosen.lit_start;
    parsed_in.long_match = chosen.long_match;
    parsed_in.long_start = chosen.long_start;
    parsed_in.chunk_end  = chunk_end;
  end

  jg_skid #(
      .T(parsed_t)
  ) u_parsed (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (info_valid_i),
      .in_ready_o (info_ready_o),
      .in_data_i  (parsed_in),
      .out_valid_o(parsed_valid),
      .out_ready_i(parsed_ready),
      .out_data_o (parsed)
  );

  assign take = info_valid_i && info_ready_o;

  // bytes the chunk's sequences add, and literals not yet in a sequence, which will be stored
  // whatever follows
  always_comb begin
    counted_in       = '0;
    counted_in.slot  = parsed.slot;
    counted_in.first = parsed.first;
    counted_in.last  = parsed.last;
    counted_in.seq   = parsed.seq;
    for (int s = 0; s < ChunkSeqs; s++) begin
      if (parsed.seq[s].valid) begin
        counted_in.chunk_bytes = counted_in.chunk_bytes +
            seq_bytes(parsed.seq[s].has_match, parsed.seq[s].lit_len, parsed.seq[s].match_len);
      end
    end
    if (parsed.long_match) begin
      counted_in.pending = CountW'(PosW'(parsed.long_start - parsed.lit));
    end else if (!parsed.last && (parsed.chunk_end > parsed.lit)) begin
      counted_in.pending = CountW'(PosW'(parsed.chunk_end - parsed.lit));
    end
  end

  jg_skid #(
      .T(counted_t)
  ) u_counted (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (parsed_valid),
      .in_ready_o (parsed_ready),
      .in_data_i  (counted_in),
      .out_valid_o(counted_valid),
      .out_ready_i(advance),
      .out_data_o (counted)
  );

  logic [CountW-1:0] bytes_done;
  logic [CountW-1:0] bytes_n;
  logic              aborted;
  logic              over;

  assign bytes_done = counted.first ? '0 : bytes_q;
  assign aborted    = counted.first ? 1'b0 : aborted_q;

  assign bytes_n = bytes_done + counted.chunk_bytes;
  assign over    = (bytes_n + counted.pending) > CountW'(jg_pkg::MaxLz4Stored);

  // records wait in an output register and take the sequences of later chunks until they are full.
  // A record with a long literal run is offered at once, because the packer can start on it.
  logic                 new_valid;
  rec_t                 new_rec;
  logic [RecCountW-1:0] new_count;
  logic                 out_valid_q;
  rec_t                 out_q;
  logic [RecCountW-1:0] out_count_q;
  logic                 push;
  logic                 can_merge;
  logic                 merge;
  logic                 hold;
  logic                 new_wide;
  logic                 out_wide_q;

  assign new_valid = counted_valid && !aborted && (counted.seq[0].valid || over || counted.last);

  always_comb begin
    new_rec      = '0;
    new_rec.slot = counted.slot;
    new_rec.raw  = over;
    new_rec.last = counted.last;
    new_count    = '0;
    new_wide     = 1'b0;
    if (!over) begin
      for (int s = 0; s < ChunkSeqs; s++) begin
        new_rec.seq[s] = counted.seq[s];
        if (counted.seq[s].valid) begin
          new_count = new_count + 1'b1;
          new_wide  = new_wide || (counted.seq[s].lit_len > PosW'(LitPerCycle));
        end
      end
    end
  end

  assign can_merge = out_valid_q && !out_q.raw && !out_q.last && !new_rec.raw &&
      (out_count_q + new_count <= RecCountW'(SeqPerRec));
  assign hold = (out_count_q < RecCountW'(SeqPerRec)) && !out_wide_q && !out_q.raw && !out_q.last &&
      !(counted_valid && new_valid && !can_merge);
  assign push = out_valid_q && rec_ready_i && !hold;
  assign merge = can_merge && !push;
  assign advance = counted_valid && (!new_valid || !out_valid_q || push || merge);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (advance && new_valid) begin
      out_valid_q <= 1'b1;
    end else if (push) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && new_valid) begin
      if (merge) begin
        for (int s = 0; s < SeqPerRec; s++) begin
          for (int t = 0; t < ChunkSeqs; t++) begin
            if ((s == int'(out_count_q) + t) && (t < int'(new_count))) begin
              out_q.seq[s] <= new_rec.seq[t];
            end
          end
        end
        out_q.last  <= new_rec.last;
        out_count_q <= out_count_q + new_count;
        out_wide_q  <= out_wide_q || new_wide;
      end else begin
        out_q       <= new_rec;
        out_count_q <= new_count;
        out_wide_q  <= new_wide;
      end
    end
  end

  // offered only while the fifo has room, so a merge never changes an offered record
  assign rec_valid_o  = push;
  assign rec_o        = out_q;

  assign abort_o      = advance && !aborted && over;
  assign abort_slot_o = counted.slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lit_start_q  <= '0;
      covered_q    <= '0;
      long_q       <= 1'b0;
      long_start_q <= '0;
      long_next_q  <= '0;
      long_off_q   <= '0;
      back_pos_q   <= '0;
      back_next_q  <= '0;
      bytes_q      <= '0;
      aborted_q    <= 1'b0;
    end else begin
      if (take) begin
        lit_start_q  <= chosen.lit_start;
        covered_q    <= chosen.covered;
        long_q       <= chosen.long_match;
        long_start_q <= chosen.long_start;
        long_next_q  <= chosen.long_next;
        long_off_q   <= chosen.long_off;
        back_pos_q   <= chosen.back_pos;
        back_next_q  <= chosen.back_next;
      end
      if (advance) begin
        bytes_q   <= bytes_n;
        aborted_q <= aborted || over;
      end
    end
  end

`ifndef SYNTHESIS
  a_no_match_in_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take && last |-> first_from[0] == 4'(WordBytes));
  a_no_long_at_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take && last |-> !chosen.long_match);
  a_lit_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take |-> chosen.lit_start <= PosW'(jg_pkg::GranuleBytes));
  a_long_next_in_chunk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take && long_match |-> (long_next >= base) && (long_next < chunk_end));
  a_record_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(
      rec_o
  ));

  // record merging and the raw decision
  cp_record_merge :
  cover property (@(posedge clk_i) disable iff (!rst_ni) advance && new_valid && merge);
  cp_record_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_q && !rec_ready_i && (out_count_q == RecCountW'(SeqPerRec)));
  cp_raw_decision :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_o);
  cp_long_match_to_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni) take && last && long_match && !chosen.long_match);
`endif

endmodule
