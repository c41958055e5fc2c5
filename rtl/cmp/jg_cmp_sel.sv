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
  logic [PosW-1:0] lit_start_q;
  logic [PosW-1:0] covered_q;
  logic            long_q;
  logic [PosW-1:0] long_start_q;
  logic [PosW-1:0] long_next_q;
  logic [OffW-1:0] long_off_q;

  logic [PosW-1:0] base;
  logic            first;
  logic            last;
  logic            take;

  assign base  = {1'b0, info_i.chunk, 3'b000};
  assign first = (info_i.chunk == '0);
  assign last  = (info_i.chunk == ChunkW'(LastChunk));

  logic [PosW-1:0] chunk_end;
  assign chunk_end = base + PosW'(WordBytes);

  // a granule cut short by the raw decision jumps to its last chunk, which starts afresh
  logic [ChunkW-1:0] prev_chunk_q;
  logic              restart;

  assign restart = first || (info_i.chunk != prev_chunk_q + 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_chunk_q <= '1;
    end else if (take) begin
      prev_chunk_q <= info_i.chunk;
    end
  end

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

  assign back_pos = base[OffW-1:0] - long_off;
  assign back_word = back_pos[OffW-1:3];
  assign back_pair[WordBytes-1:0] = inbuf_i[info_i.slot][back_word];
  assign back_pair[2*WordBytes-1:WordBytes] = inbuf_i[info_i.slot][back_word+1'b1];
  assign back_bytes = back_pair[back_pos[2:0]+:WordBytes];
  assign here_bytes = inbuf_i[info_i.slot][info_i.chunk];

  // extension of the long match, then greedy choice of new matches
  logic                 long_continues;
  logic [     PosW-1:0] lit_start_n;
  logic [     PosW-1:0] covered_n;
  logic                 long_n;
  logic [     PosW-1:0] long_start_n;
  logic [     OffW-1:0] long_off_n;
  seq_t [SeqPerRec-1:0] seq;

  always_comb begin
    logic        [3:0] cursor;
    logic        [3:0] from;
    logic              found;
    logic        [2:0] stop_at;
    int unsigned       count;

    seq            = '0;
    count          = 0;
    from           = '0;
    found          = 1'b0;
    stop_at        = '0;
    lit_start_n    = lit_start;
    long_n         = long_match;
    long_start_n   = long_start;
    long_off_n     = long_off;
    long_continues = 1'b0;
    cursor         = '0;

    if (long_match) begin
      from    = 4'(long_next - base);
      found   = 1'b0;
      stop_at = '0;
      for (int j = WordBytes - 1; j >= 0; j--) begin
        if ((4'(j) >= from) &&
            ((here_bytes[j] != back_bytes[j]) || (base + PosW'(j) >= PosW'(MatchEndMax)))) begin
          found   = 1'b1;
          stop_at = 3'(j);
        end
      end
      if (found) begin
        seq[0].valid     = 1'b1;
        seq[0].has_match = 1'b1;
        seq[0].lit_start = lit_start;
        seq[0].lit_len   = long_start - lit_start;
        seq[0].off       = long_off;
        seq[0].match_len = base + PosW'(stop_at) - long_start;
        count            = 1;
        lit_start_n      = base + PosW'(stop_at);
        long_n           = 1'b0;
        cursor           = {1'b0, stop_at};
      end else begin
        long_continues = 1'b1;
        cursor         = 4'(WordBytes);
      end
    end else if (covered > base) begin
      cursor = 4'(covered - base);
    end

    for (int j = 0; j < WordBytes; j++) begin
      if (!long_n && (4'(j) >= cursor) && info_i.cand[j].valid) begin
        if (info_i.cand[j].len == 4'(KeyBytes)) begin
          long_n       = 1'b1;
          long_start_n = base + PosW'(j);
          long_off_n   = info_i.cand[j].off;
        end else begin
          seq[count].valid     = 1'b1;
          seq[count].has_match = 1'b1;
          seq[count].lit_start = lit_start_n;
          seq[count].lit_len   = base + PosW'(j) - lit_start_n;
          seq[count].off       = info_i.cand[j].off;
          seq[count].match_len = PosW'(info_i.cand[j].len);
          count                = count + 1;
          lit_start_n          = base + PosW'(j) + PosW'(info_i.cand[j].len);
          cursor               = 4'(j) + info_i.cand[j].len;
        end
      end
    end

    // closing literals
    if (last) begin
      seq[count].valid     = 1'b1;
      seq[count].has_match = 1'b0;
      seq[count].lit_start = lit_start_n;
      seq[count].lit_len   = PosW'(jg_pkg::GranuleBytes) - lit_start_n;
    end

    covered_n = long_continues ? base + PosW'(WordBytes) : base + PosW'(cursor);
  end

  logic [PosW-1:0] long_next_n;
  assign long_next_n = long_continues ? base + PosW'(WordBytes) : long_start_n + PosW'(KeyBytes);

  // second stage: block size so far and the raw decision
  logic                 counted_valid_q;
  logic                 counted_slot_q;
  logic                 counted_first_q;
  logic                 counted_last_q;
  seq_t [SeqPerRec-1:0] counted_seq_q;
  logic [     PosW-1:0] counted_lit_q;
  logic                 counted_long_q;
  logic [     PosW-1:0] counted_long_start_q;
  logic [     PosW-1:0] counted_end_q;
  logic [   CountW-1:0] bytes_q;
  logic                 aborted_q;
  logic                 advance;

  assign info_ready_o = !counted_valid_q || advance;
  assign take         = info_valid_i && info_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counted_valid_q <= 1'b0;
    end else if (info_ready_o) begin
      counted_valid_q <= info_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      counted_slot_q       <= info_i.slot;
      counted_first_q      <= first;
      counted_last_q       <= last;
      counted_seq_q        <= seq;
      counted_lit_q        <= lit_start_n;
      counted_long_q       <= long_n;
      counted_long_start_q <= long_start_n;
      counted_end_q        <= chunk_end;
    end
  end

  logic [CountW-1:0] bytes_done;
  logic [CountW-1:0] bytes_n;
  logic [CountW-1:0] pending;
  logic              aborted;
  logic              over;

  assign bytes_done = counted_first_q ? '0 : bytes_q;
  assign aborted    = counted_first_q ? 1'b0 : aborted_q;

  always_comb begin
    bytes_n = bytes_done;
    for (int s = 0; s < SeqPerRec; s++) begin
      if (counted_seq_q[s].valid) begin
        bytes_n = bytes_n + seq_bytes(counted_seq_q[s].has_match, counted_seq_q[s].lit_len,
                                      counted_seq_q[s].match_len);
      end
    end

    // literals not yet in a sequence will be stored whatever follows
    if (counted_long_q) begin
      pending = CountW'(PosW'(counted_long_start_q - counted_lit_q));
    end else if (!counted_last_q && (counted_end_q > counted_lit_q)) begin
      pending = CountW'(PosW'(counted_end_q - counted_lit_q));
    end else begin
      pending = '0;
    end
    over = (bytes_n + pending) > CountW'(jg_pkg::MaxLz4Stored);
  end

  // records wait in an output register; while the fifo is full the next one is merged into it,
  // so the packer sees two sequences of separate chunks together
  logic       new_valid;
  rec_t       new_rec;
  logic [1:0] new_count;
  logic       out_valid_q;
  rec_t       out_q;
  logic [1:0] out_count_q;
  logic       push;
  logic       merge;

  assign new_valid = counted_valid_q && !aborted && (counted_seq_q[0].valid || over || counted_last_q);

  always_comb begin
    new_rec      = '0;
    new_rec.slot = counted_slot_q;
    new_rec.raw  = over;
    new_rec.last = counted_last_q;
    new_count    = '0;
    if (!over) begin
      new_rec.seq = counted_seq_q;
      for (int s = 0; s < SeqPerRec; s++) begin
        if (counted_seq_q[s].valid) begin
          new_count = new_count + 2'd1;
        end
      end
    end
  end

  assign push = out_valid_q && rec_ready_i;
  assign merge = out_valid_q && !rec_ready_i && !out_q.raw && !out_q.last && !new_rec.raw &&
      (3'(out_count_q) + 3'(new_count) <= 3'(SeqPerRec));
  assign advance = counted_valid_q && (!new_valid || !out_valid_q || push || merge);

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
          for (int t = 0; t < SeqPerRec; t++) begin
            if ((s == int'(out_count_q) + t) && (t < int'(new_count))) begin
              out_q.seq[s] <= new_rec.seq[t];
            end
          end
        end
        out_q.last  <= new_rec.last;
        out_count_q <= out_count_q + new_count;
      end else begin
        out_q       <= new_rec;
        out_count_q <= new_count;
      end
    end
  end

  // offered only while the fifo has room, so a merge never changes an offered record
  assign rec_valid_o  = out_valid_q && rec_ready_i;
  assign rec_o        = out_q;

  assign abort_o      = advance && !aborted && over;
  assign abort_slot_o = counted_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lit_start_q  <= '0;
      covered_q    <= '0;
      long_q       <= 1'b0;
      long_start_q <= '0;
      long_next_q  <= '0;
      long_off_q   <= '0;
      bytes_q      <= '0;
      aborted_q    <= 1'b0;
    end else begin
      if (take) begin
        lit_start_q  <= lit_start_n;
        covered_q    <= covered_n;
        long_q       <= long_n;
        long_start_q <= long_start_n;
        long_next_q  <= long_next_n;
        long_off_q   <= long_off_n;
      end
      if (advance) begin
        bytes_q   <= bytes_n;
        aborted_q <= aborted || over;
      end
    end
  end

`ifndef SYNTHESIS
  a_no_long_at_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take && last |-> !long_n);
  a_lit_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take |-> lit_start_n <= PosW'(jg_pkg::GranuleBytes));
  a_long_next_in_chunk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take && long_match |-> (long_next >= base) && (long_next < chunk_end));
  a_record_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(
      rec_o
  ));
`endif

endmodule
