module jg_tag_compare
  import jg_pkg::*;
  import jg_tag_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter type walk_t = logic,
    parameter type ent_t = logic,
    localparam int unsigned Ways = Cfg.TagWays
) (
    input  logic                          valid_i,
    input  walk_t                         op_i,
    input  ent_t                          way_rdata_i [Cfg.TagWays],
    input  jg_tag_idx_t                   head_rdata_i,
    input  logic        [Cfg.TagWays-1:0] linked_i,
    input  logic                          head_valid_i,
    // a chain hop goes straight back to issue, anything else on to the decision
    output logic                          hop_o,
    output walk_t                         hop_op_o,
    output logic                          to_decide_o,
    output walk_t                         decide_op_o
);

  localparam int unsigned Sets = Cfg.TagSets;
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned WayW = $clog2(Ways);
  localparam int unsigned IdxW = SetW + WayW;
  localparam int unsigned ChainMax = Cfg.ChainMax;
  localparam int unsigned PosW = $clog2(ChainMax + 1);

  function automatic logic [WayW-1:0] way_of(jg_tag_idx_t idx);
    return WayW'(idx & jg_tag_idx_t'(Ways - 1));
  endfunction

  function automatic jg_tag_idx_t idx_of(logic [SetW-1:0] row, logic [WayW-1:0] way);
    jg_tag_idx_t idx;
    idx = '0;
    idx[IdxW-1:0] = {row, way};
    return idx;
  endfunction

  always_comb begin
    ent_t entry;
    logic [Ways-1:0] way_hit;
    hop_o       = 1'b0;
    hop_op_o    = op_i;
    to_decide_o = 1'b0;
    decide_op_o = op_i;
    entry       = way_rdata_i[way_of(op_i.cur)];
    way_hit     = '0;
    for (int w = 0; w < Ways; w++) begin
      way_hit[w] = linked_i[w] && (way_rdata_i[w].granule == op_i.op.granule);
    end
    if (valid_i) begin
      case (op_i.phase)
        // the home pass of a target found by index goes round through the replay queue, so
        // it cannot read the head before a pending write lands
        PhDirect: begin
          to_decide_o = 1'b1;
          if (linked_i[way_of(op_i.op.target)]) begin
            decide_op_o.op.granule = entry.granule;
            decide_op_o.set        = set_of(entry.granule, SetW);
            decide_op_o.resolved   = 1'b1;
          end
        end
        PhHome: begin
          decide_op_o.head = head_rdata_i;
          if (way_hit != '0) begin
            to_decide_o           = 1'b1;
            decide_op_o.found     = 1'b1;
            decide_op_o.found_pos = '0;
            for (int w = Ways - 1; w >= 0; w--) begin
              if (way_hit[w]) begin
                decide_op_o.found_idx = idx_of(op_i.set[SetW-1:0], WayW'(w));
                decide_op_o.found_ent = way_rdata_i[w];
              end
            end
          end else if (head_valid_i && !op_i.stale) begin
            hop_o          = 1'b1;
            hop_op_o.head  = head_rdata_i;
            hop_op_o.cur   = head_rdata_i;
            hop_op_o.phase = PhChain;
          end else begin
            to_decide_o = 1'b1;
          end
        end
        PhChain: begin
          if (way_hit[way_of(op_i.cur)]) begin
            to_decide_o           = 1'b1;
            decide_op_o.found     = 1'b1;
            decide_op_o.found_idx = op_i.cur;
            decide_op_o.found_ent = entry;
            for (int k = 0; k < ChainMax; k++) begin
              if (op_i.chain_valid == ChainMax'((1 << k) - 1)) begin
                decide_op_o.found_pos = PosW'(k + 1);
              end
            end
          end else begin
            hop_op_o.chain_valid = (op_i.chain_valid << 1) | ChainMax'(1);
            decide_op_o.chain_valid = hop_op_o.chain_valid;
            for (int k = 0; k < ChainMax; k++) begin
              if (op_i.chain_valid == ChainMax'((1 << k) - 1)) begin
                hop_op_o.chain_idx[k]    = op_i.cur;
                hop_op_o.chain_ent[k]    = entry;
                decide_op_o.chain_idx[k] = op_i.cur;
                decide_op_o.chain_ent[k] = entry;
              end
            end
            if (entry.next_valid && !hop_op_o.chain_valid[ChainMax-1] && !op_i.stale) begin
              hop_o        = 1'b1;
              hop_op_o.cur = entry.next;
            end else begin
              to_decide_o = 1'b1;
            end
          end
        end
        default: to_decide_o = 1'b1;
      endcase
    end
  end

endmodule
