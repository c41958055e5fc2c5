module jg_tag_issue
  import jg_pkg::*;
  import jg_tag_pkg::*;
#(
    parameter jg_cfg_t Cfg = JgCfgFull,
    parameter type walk_t = logic,
    parameter type wr_t = logic,
    parameter type replay_t = logic,
    localparam int unsigned SetW = $clog2(Cfg.TagSets),
    localparam int unsigned Ways = Cfg.TagWays
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic     [NumReq-1:0] req_valid_i,
    output logic     [NumReq-1:0] req_ready_o,
    input  tag_op_t               req_op_i      [NumReq],
    input  logic                  hop_i,
    input  walk_t                 hop_op_i,
    input  logic                  wq_valid_i,
    input  wr_t                   wq_i,
    input  logic                  replay_valid_i,
    input  replay_t               replay_head_i,
    input  logic                  clearing_i,
    // the pass issued, and the kind of a new operation
    output logic                  issue_o,
    output logic                  new_issue_o,
    output op_kind_e              new_kind_o,
    output logic                  replay_o,
    output logic                  wq_fire_o,
    output walk_t                 issue_op_o,
    // RAM controls
    output logic     [  SetW-1:0] way_row_o     [  Ways],
    output logic     [  Ways-1:0] way_req_o,
    output logic     [  Ways-1:0] way_we_o,
    output logic                  head_req_o,
    output logic                  head_we_o,
    output logic     [  SetW-1:0] head_addr_o
);

  localparam int unsigned WayW = $clog2(Ways);

  logic [NumReq-1:0] gnt;
  logic [ReqW-1:0] gnt_idx;
  tag_op_t req_op_pad[2**ReqW];
  logic [SetW-1:0] req_set_pad[2**ReqW];
  walk_t fresh_op;
  logic new_fresh;
  logic [SetW-1:0] fresh_row;
  logic [SetW-1:0] base_row;
  logic [Ways-1:0] base_way_req;
  logic [Ways-1:0] base_way_we;
  logic base_head_req;
  logic base_head_we;
  logic [SetW-1:0] base_head_addr;

  function automatic logic [SetW-1:0] row_of(jg_tag_idx_t idx);
    return SetW'(idx >> WayW);
  endfunction

  jg_rr_arb #(
      .N(NumReq)
  ) u_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(req_valid_i),
      .advance_i(new_issue_o),
      .gnt_o(gnt),
      .gnt_idx_o(gnt_idx)
  );

  // unused codes of the grant index read an empty operation
  // The home set of every request is hashed ahead of the grant, to keep the hash off the path
  // from the arbiter to the RAM rows.
  for (genvar r = 0; r < 2 ** ReqW; r++) begin : g_req_pad
    if (r < NumReq) begin : g_req
      assign req_op_pad[r]  = req_op_i[r];
      assign req_set_pad[r] = SetW'(set_of(req_op_i[r].granule, SetW));
    end else begin : g_none
      assign req_op_pad[r]  = '0;
      assign req_set_pad[r] = '0;
    end
  end

  assign wq_fire_o = wq_valid_i && !hop_i;
  assign replay_o = replay_valid_i && !hop_i && !wq_valid_i;
  assign new_fresh = !wq_valid_i && !replay_valid_i && !clearing_i && (req_valid_i != '0);
  assign new_issue_o = !hop_i && new_fresh;
  assign req_ready_o = new_issue_o ? gnt : '0;
  assign issue_o = hop_i || replay_o || new_issue_o;

  // a fresh pass starts from the home set, or from the target entry when the granule is unknown
  always_comb begin
    fresh_op = '0;
    if (replay_valid_i) begin
      fresh_op.req = replay_head_i.req;
      fresh_op.op = replay_head_i.op;
      fresh_op.resolved = replay_head_i.resolved;
      fresh_op.set = set_of(replay_head_i.op.granule, SetW);
    end else begin
      fresh_op.req = gnt_idx;
      fresh_op.op = req_op_pad[gnt_idx];
      fresh_op.set[SetW-1:0] = req_set_pad[gnt_idx];
    end
    fresh_op.cur = fresh_op.op.target;
    if ((fresh_op.op.kind == OpDrop || fresh_op.op.kind == OpEvict) && !fresh_op.resolved) begin
      fresh_op.phase = PhDirect;
    end else begin
      fresh_op.phase = PhHome;
    end
  end

  assign issue_op_o = hop_i ? hop_op_i : fresh_op;
  assign fresh_row  = (fresh_op.phase == PhHome) ? fresh_op.set[SetW-1:0] : row_of(fresh_op.cur);

  // RAM access: the pending write or the fresh pass first, and a hop_i picks only between its own
  // row and that one, because the hop_i decision comes late
  always_comb begin
    base_row       = '0;
    base_way_req   = '0;
    base_way_we    = '0;
    base_head_req  = 1'b0;
    base_head_we   = 1'b0;
    base_head_addr = '0;
    if (wq_valid_i) begin
      base_row       = wq_i.row;
      base_way_req   = Ways'(wq_i.way_we) << wq_i.way;
      base_way_we    = base_way_req;
      base_head_req  = wq_i.head_we;
      base_head_we   = wq_i.head_we;
      base_head_addr = wq_i.head_set;
    end else if (replay_valid_i || new_fresh) begin
      if (fresh_op.phase == PhHome) begin
        base_row       = fresh_row;
        base_way_req   = '1;
        base_head_req  = 1'b1;
        base_head_addr = fresh_op.set[SetW-1:0];
      end else begin
        base_row     = fresh_row;
        base_way_req = '1;
      end
    end
  end

  // each way RAM gets its own row, so no net drives every macro; a way that is not written
  // takes the row of the pass, which it does not use
  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      if (hop_i) begin
        way_row_o[w] = row_of(hop_op_i.cur);
      end else if (wq_valid_i && !(wq_i.way_we && (wq_i.way == WayW'(w)))) begin
        way_row_o[w] = fresh_row;
      end else begin
        way_row_o[w] = base_row;
      end
    end
  end
  assign way_req_o   = hop_i ? '1 : base_way_req;
  assign way_we_o    = hop_i ? '0 : base_way_we;
  assign head_req_o  = !hop_i && base_head_req;
  assign head_we_o   = !hop_i && base_head_we;
  assign head_addr_o = base_head_addr;

  assign new_kind_o = req_op_pad[gnt_idx].kind;

  // the write data goes to the RAMs directly
  logic unused_wq;
  assign unused_wq = ^{wq_i.ent, wq_i.head};

endmodule
