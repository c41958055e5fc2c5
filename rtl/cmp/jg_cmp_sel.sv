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

  // candidates worked out into walks, one cycle ahead of the choice
  logic        walk_valid;
  logic        walk_ready;
  chunk_walk_t walk_in;

  jg_cmp_walk u_walk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .inbuf_i     (inbuf_i),
      .info_valid_i(info_valid_i),
      .info_ready_o(info_ready_o),
      .info_i      (info_i),
      .walk_valid_o(walk_valid),
      .walk_ready_i(walk_ready),
      .walk_o      (walk_in)
  );

  // parse state carried from chunk to chunk, with the positions of the next chunk kept relative
  logic [        PosW-1:0] lit_start_q;
  logic [             2:0] cursor_q;
  logic                    long_q;
  logic [        PosW-1:0] long_start_q;
  logic [             2:0] from_q;
  logic [        OffW-1:0] long_off_q;
  logic [GranuleWords-1:0] back_hot_q;
  logic [             2:0] back_byte_q;

  logic [  PosW-1:0] base;
  logic              first;
  logic              last;
  logic              take;

  assign base  = {1'b0, walk_in.chunk, 3'b000};
  assign first = (walk_in.chunk == '0);
  assign last  = (walk_in.chunk == ChunkW'(LastChunk));

  logic [PosW-1:0] chunk_end;
  assign chunk_end = base + PosW'(WordBytes);

  // a granule cut short by the raw decision jumps to its last chunk, which starts afresh
  logic            restart;
  logic [PosW-1:0] lit_start;
  logic [     2:0] cursor;
  logic            long_match;
  logic [PosW-1:0] long_start;
  logic [OffW-1:0] long_off;

  assign restart = walk_in.restart;

  always_comb begin
    if (restart) begin
      lit_start  = '0;
      cursor     = '0;
      long_match = 1'b0;
      long_start = '0;
      long_off   = '0;
    end else begin
      lit_start  = lit_start_q;
      cursor     = cursor_q;
      long_match = long_q;
      long_start = long_start_q;
      long_off   = long_off_q;
    end
  end

  // Earlier bytes at the long match's offset. The word that holds the first of them is kept
  // one-hot, so the fetch is one and-or level behind the register rather than a tree of selects,
  // because the compare and the choice of walk follow it in the same cycle.
  logic [GranuleWords-1:0]     back_hot_after;
  logic [       WordW-1:0]     back_low;
  logic [       WordW-1:0]     back_high;
  logic [2*WordBytes-1:0][7:0] back_pair;
  logic [  WordBytes-1:0][7:0] back_bytes;

  assign back_hot_after = {back_hot_q[GranuleWords-2:0], back_hot_q[GranuleWords-1]};

  always_comb begin
    back_low  = '0;
    back_high = '0;
    for (int s = 0; s < Slots; s++) begin
      for (int w = 0; w < GranuleWords; w++) begin
        if (walk_in.slot == 1'(s)) begin
          back_low  = back_low | ({WordW{back_hot_q[w]}} & inbuf_i[s][w]);
          back_high = back_high | ({WordW{back_hot_after[w]}} & inbuf_i[s][w]);
        end
      end
    end
  end

  assign back_pair  = {back_high, back_low};
  assign back_bytes = back_pair[back_byte_q+:WordBytes];

  // the long match stops at the first byte that differs from the bytes at its offset, or at the
  // block end
  logic       found;
  logic [2:0] stop_at;

  always_comb begin
    found   = 1'b0;
    stop_at = '0;
    for (int j = WordBytes - 1; j >= 0; j--) begin
      if ((3'(j) >= from_q) && ((walk_in.here[j] != back_bytes[j]) || walk_in.at_end[j])) begin
        found   = 1'b1;
        stop_at = 3'(j);
      end
    end
  end

  // the compare only picks the walk: from the stop, from the first uncovered byte, or none while
  // the long match goes on
  logic  stopped;
  logic  continued;
  walk_t chosen;

  assign stopped   = long_match && found;
  assign continued = long_match && !found;

  always_comb begin
    if (continued) begin
      chosen = '0;
    end else if (stopped) begin
      chosen = walk_in.walk[stop_at];
    end else begin
      chosen = walk_in.walk[cursor];
    end
  end

  // the word of each walk's open match, decoded from the registered walks beside the compare
  logic [WordBytes-1:0][GranuleWords-1:0] walk_hot;
  logic [   GranuleWords-1:0]             chosen_hot;

  always_comb begin
    for (int start = 0; start < WordBytes; start++) begin
      walk_hot[start] = '0;
      walk_hot[start][walk_in.walk[start].back_pos[OffW-1:3]] = 1'b1;
    end
  end

  assign chosen_hot = stopped ? walk_hot[stop_at] : walk_hot[cursor];

  // state for the next chunk, with the positions in this chunk taken from its index alone
  logic [        PosW-1:0] lit_start_next;
  logic                    long_next;
  logic [        PosW-1:0] long_start_next;
  logic [             2:0] from_next;
  logic [        OffW-1:0] long_off_next;
  logic [GranuleWords-1:0] back_hot_next;
  logic [             2:0] back_byte_next;
  logic [        PosW-1:0] lit_end;

  assign lit_end = chosen.lit_end[3] ? {chunk_end[PosW-1:3], chosen.lit_end[2:0]} :
      {base[PosW-1:3], chosen.lit_end[2:0]};
  assign lit_start_next = chosen.step[0].valid ? lit_end :
      stopped ? {base[PosW-1:3], stop_at} : lit_start;
  assign long_next = continued || chosen.long_match;
  assign long_start_next = chosen.long_match ? {base[PosW-1:3], chosen.long_pos} : long_start;
  assign from_next = chosen.long_match ? chosen.long_pos : 3'd0;
  assign long_off_next = chosen.long_match ? chosen.long_off : long_off;
  assign back_hot_next = chosen.long_match ? chosen_hot : back_hot_after;
  assign back_byte_next = chosen.long_match ? chosen.back_pos[2:0] : back_byte_q;

  // The choice is registered before any sequence length is worked out, so that no cycle both
  // fetches the bytes at the long match's offset and subtracts positions.
  typedef struct packed {
    logic              slot;
    logic              first;
    logic              last;
    logic [ChunkW-1:0] chunk;
    logic              stopped;
    logic [2:0]        stop_at;
    step_t [1:0]       step;
    logic [PosW-1:0]   lit_start;
    logic [PosW-1:0]   long_start;
    logic [OffW-1:0]   long_off;
    logic [PosW-1:0]   lit;
    logic              long_match;
    logic [PosW-1:0]   open_start;
  } picked_t;

  picked_t picked_in;
  picked_t picked;
  logic    picked_valid;
  logic    picked_ready;

  always_comb begin
    picked_in            = '0;
    picked_in.slot       = walk_in.slot;
    picked_in.first      = first;
    picked_in.last       = last;
    picked_in.chunk      = walk_in.chunk;
    picked_in.stopped    = stopped;
    picked_in.stop_at    = stop_at;
    picked_in.step       = chosen.step;
    picked_in.lit_start  = lit_start;
    picked_in.long_start = long_start;
    picked_in.long_off   = long_off;
    picked_in.lit        = lit_start_next;
    picked_in.long_match = long_next;
    picked_in.open_start = long_start_next;
  end

  jg_skid #(
      .T(picked_t)
  ) u_picked (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (walk_valid),
      .in_ready_o (walk_ready),
      .in_data_i  (picked_in),
      .out_valid_o(picked_valid),
      .out_ready_i(picked_ready),
      .out_data_o (picked)
  );

  assign take = walk_valid && walk_ready;

  // sequences of the chunk: the stopped long match, the closing literals of the last chunk and up
  // to two new matches
  logic [     PosW-1:0] picked_base;
  seq_t [ChunkSeqs-1:0] seq;
  logic [     PosW-1:0] lit_start_n;

  assign picked_base = {1'b0, picked.chunk, 3'b000};

  always_comb begin
    int unsigned count;

    seq         = '0;
    count       = 0;
    lit_start_n = picked.lit_start;

    if (picked.stopped) begin
      seq[0].valid     = 1'b1;
      seq[0].has_match = 1'b1;
      seq[0].lit_start = picked.lit_start;
      seq[0].lit_len   = picked.long_start - picked.lit_start;
      seq[0].off       = picked.long_off;
      seq[0].match_len = picked_base + PosW'(picked.stop_at) - picked.long_start;
      count            = 1;
      lit_start_n      = picked_base + PosW'(picked.stop_at);
    end

    // no match starts in the last chunk, so nothing is added after the closing literals
    if (picked.last) begin
      seq[count].valid     = 1'b1;
      seq[count].has_match = 1'b0;
      seq[count].lit_start = lit_start_n;
      seq[count].lit_len   = PosW'(jg_pkg::GranuleBytes) - lit_start_n;
    end

    for (int step = 0; step < 2; step++) begin
      if (picked.step[step].valid) begin
        seq[count].valid     = 1'b1;
        seq[count].has_match = 1'b1;
        seq[count].lit_start = lit_start_n;
        seq[count].lit_len   = picked_base + PosW'(picked.step[step].pos) - lit_start_n;
        seq[count].off       = picked.step[step].off;
        seq[count].match_len = PosW'(picked.step[step].len);
        count                = count + 1;
        lit_start_n          = picked_base + PosW'(picked.step[step].pos) +
            PosW'(picked.step[step].len);
      end
    end
  end

  // the sequences pass a register stage and a skid register, so that the byte sums get a cycle
  // of their own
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
    logic [CountW+1:0]    room;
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
    parsed_in.slot       = picked.slot;
    parsed_in.first      = picked.first;
    parsed_in.last       = picked.last;
    parsed_in.seq        = seq;
    parsed_in.lit        = picked.lit;
    parsed_in.long_match = picked.long_match;
    parsed_in.long_start = picked.open_start;
    parsed_in.chunk_end  = picked_base + PosW'(WordBytes);
  end

  // ready passes through this stage to the skid register behind it, whose ready is a flop
  logic parsed_valid_q;

  assign picked_ready = !parsed_valid_q || parsed_ready;
  assign parsed_valid = parsed_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parsed_valid_q <= 1'b0;
    end else if (picked_ready) begin
      parsed_valid_q <= picked_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (picked_valid && picked_ready) begin
      parsed <= parsed_in;
    end
  end

  // bytes the chunk's sequences add, and literals not yet in a sequence, which will be stored
  // whatever follows. Both are taken off the block limit here, so that the raw decision behind the
  // register is a single compare.
  always_comb begin
    logic [CountW-1:0] pending;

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
    pending = '0;
    if (parsed.long_match) begin
      pending = CountW'(PosW'(parsed.long_start - parsed.lit));
    end else if (!parsed.last && (parsed.chunk_end > parsed.lit)) begin
      pending = CountW'(PosW'(parsed.chunk_end - parsed.lit));
    end
    counted_in.room = (CountW + 2)'(jg_pkg::MaxLz4Stored) - (CountW + 2)'(counted_in.chunk_bytes) -
        (CountW + 2)'(pending);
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
  assign over    = $signed({2'b00, bytes_done}) > $signed(counted.room);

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
      cursor_q     <= '0;
      long_q       <= 1'b0;
      long_start_q <= '0;
      from_q       <= '0;
      long_off_q   <= '0;
      back_hot_q   <= GranuleWords'(1);
      back_byte_q  <= '0;
      bytes_q      <= '0;
      aborted_q    <= 1'b0;
    end else begin
      if (take) begin
        lit_start_q  <= lit_start_next;
        cursor_q     <= chosen.cursor;
        long_q       <= long_next;
        long_start_q <= long_start_next;
        from_q       <= from_next;
        long_off_q   <= long_off_next;
        back_hot_q   <= back_hot_next;
        back_byte_q  <= back_byte_next;
      end
      if (advance) begin
        bytes_q   <= bytes_n;
        aborted_q <= aborted || over;
      end
    end
  end

`ifndef SYNTHESIS
  a_back_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(back_hot_q));
  a_no_long_at_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take && last |-> !long_next);
  a_lit_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take |-> lit_start_next <= PosW'(jg_pkg::GranuleBytes));
  a_long_in_chunk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take && long_next |-> (long_start_next < chunk_end) && (lit_start_next <= long_start_next));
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
  cover property (@(posedge clk_i) disable iff (!rst_ni) take && last && long_match && !long_next);
`endif

endmodule
