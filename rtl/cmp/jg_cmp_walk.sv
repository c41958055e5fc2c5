module jg_cmp_walk
  import jg_cmp_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  inbuf_t      inbuf_i,
    input  logic        info_valid_i,
    output logic        info_ready_o,
    input  chunk_info_t info_i,
    output logic        walk_valid_o,
    input  logic        walk_ready_i,
    output chunk_walk_t walk_o
);

  localparam int unsigned Starts = 2 * WordBytes;

  // facts about each byte of the chunk, worked out before the register slice
  typedef struct packed {
    logic                             slot;
    logic                             restart;
    logic [ChunkW-1:0]                chunk;
    cand_t [WordBytes-1:0]            cand;
    logic [WordBytes-1:0][3:0]        first_from;
    logic [WordBytes-1:0][3:0]        after;
    logic [WordBytes-1:0][3:0]        first_after;
    logic [WordBytes-1:0]             long_cand;
    logic [WordBytes-1:0][OffW-1:0]   next_back;
    logic [WordBytes-1:0]             at_end;
  } facts_t;

  logic [OffW-1:0] chunk_end;

  assign chunk_end = {info_i.chunk, 3'b000} + OffW'(WordBytes);

  // first candidate at or after each byte
  logic [Starts-1:0][3:0] first_from;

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

  // where the match from each byte ends, the next candidate after it, and the bytes at its offset
  // for the next chunk; the long match must stop before the last five bytes
  facts_t facts_in;

  always_comb begin
    facts_in         = '0;
    facts_in.slot    = info_i.slot;
    facts_in.restart = info_i.restart;
    facts_in.chunk   = info_i.chunk;
    facts_in.cand    = info_i.cand;
    for (int j = 0; j < WordBytes; j++) begin
      facts_in.first_from[j]     = first_from[j];
      facts_in.after[j]          = 4'(j) + info_i.cand[j].len;
      facts_in.first_after[j]    = first_from[facts_in.after[j]];
      facts_in.long_cand[j]      = (info_i.cand[j].len == 4'(KeyBytes));
      facts_in.next_back[j]      = chunk_end - info_i.cand[j].off;
      facts_in.at_end[j]         = ({info_i.chunk, 3'b000} + OffW'(j) >= OffW'(MatchEndMax));
    end
  end

  logic   facts_valid;
  logic   facts_ready;
  facts_t facts;

  jg_skid #(
      .T(facts_t)
  ) u_facts (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (info_valid_i),
      .in_ready_o (info_ready_o),
      .in_data_i  (facts_in),
      .out_valid_o(facts_valid),
      .out_ready_i(facts_ready),
      .out_data_o (facts)
  );

  // at most two new matches fit in a chunk, the second starting at position 4 or later, and a
  // match of 8 bytes stays open
  walk_t [WordBytes-1:0] walk;

  always_comb begin
    for (int start = 0; start < WordBytes; start++) begin
      logic [3:0] pick;
      logic [3:0] cursor;
      logic       open;

      walk[start] = '0;
      pick        = facts.first_from[start];
      cursor      = 4'(start);
      open        = 1'b1;
      for (int step = 0; step < 2; step++) begin
        if (open && !pick[3]) begin
          if (facts.long_cand[pick[2:0]]) begin
            walk[start].long_match = 1'b1;
            walk[start].long_pos   = pick[2:0];
            walk[start].long_off   = facts.cand[pick[2:0]].off;
            walk[start].back_pos   = facts.next_back[pick[2:0]];
            open                   = 1'b0;
          end else begin
            walk[start].step[step].valid = 1'b1;
            walk[start].step[step].pos   = pick[2:0];
            walk[start].step[step].len   = facts.cand[pick[2:0]].len;
            walk[start].step[step].off   = facts.cand[pick[2:0]].off;
            cursor                       = facts.after[pick[2:0]];
            pick                         = facts.first_after[pick[2:0]];
          end
        end
      end

      walk[start].lit_end = cursor;
      walk[start].cursor  = cursor[3] ? cursor[2:0] : 3'd0;
    end
  end

  chunk_walk_t walk_in;

  always_comb begin
    walk_in         = '0;
    walk_in.slot    = facts.slot;
    walk_in.restart = facts.restart;
    walk_in.chunk   = facts.chunk;
    walk_in.at_end  = facts.at_end;
    walk_in.here    = inbuf_i[facts.slot][facts.chunk];
    walk_in.walk    = walk;
  end

  // one register stage, whose ready passes through to the register slice in front of it
  logic        valid_q;
  chunk_walk_t walk_q;

  assign facts_ready  = !valid_q || walk_ready_i;
  assign walk_valid_o = valid_q;
  assign walk_o       = walk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (facts_ready) begin
      valid_q <= facts_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (facts_valid && facts_ready) begin
      walk_q <= walk_in;
    end
  end

`ifndef SYNTHESIS
  a_walk_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_valid_o && !walk_ready_i |=> walk_valid_o && $stable(
      walk_o
  ));
  a_second_after_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    facts_valid && facts_ready |-> !walk[0].step[1].valid || (walk[0].step[1].pos >= 3'd4));
  a_no_match_in_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    info_valid_i && info_ready_o && (info_i.chunk == ChunkW'(LastChunk)) |->
      first_from[0] == 4'(WordBytes));
`endif

endmodule
