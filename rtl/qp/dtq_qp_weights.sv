// =============================================================================
// dtq_qp_weights.sv : CG scaling weights by nearest neighbour
// =============================================================================

`include "dtq_assert.svh"

module dtq_qp_weights
  import dtq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Requests and responses in order
    input  logic                                     req_valid_i,
    output logic                                     req_ready_o,
    input  dtq_wt_req_t                              req_i,
    output logic                                     resp_valid_o,
    output logic        [TileCoefs-1:0][WeightW-1:0] resp_o,

    // Scaling list rows and DC values
    output logic               sl_rd_en_o,
    output logic               sl_rd_bank_o,
    output logic [        4:0] sl_rd_id_o,
    output logic [        2:0] sl_rd_row_o,
    input  logic [       63:0] sl_rd_data_i,
    input  logic [WeightW-1:0] sl_dc_i     [NumBanks][NumScalingLists]
);

  localparam int unsigned RowCoefs = 4;
  localparam logic [4:0] FirstDcId = 5'd14;
  localparam logic [4:0] First4x4Id = 5'd2;
  localparam logic [4:0] First8x8Id = 5'd8;

  function automatic logic flat_list(logic ts, logic [4:0] id);
    return ts || (id >= 5'(NumScalingLists));
  endfunction

  function automatic logic [1:0] matrix_log2(logic [4:0] id);
    if (id < First4x4Id) begin
      return 2'd1;
    end else if (id < First8x8Id) begin
      return 2'd2;
    end
    return 2'd3;
  endfunction

  // Matrix index of a block coordinate
  function automatic logic [2:0] matrix_index(logic [PosW-1:0] coord, logic [1:0] log2_matrix,
                                              logic [2:0] log2_size);
    logic [PosW+2:0] scaled;
    scaled = (PosW + 3)'(coord) << log2_matrix;
    return 3'(scaled >> log2_size);
  endfunction

  // One matrix row serves 2^(log2h - log2 matrix) block rows, capped at the CG
  function automatic logic [1:0] row_span(logic [1:0] log2_matrix, logic [2:0] log2_size);
    if (log2_size <= 3'(log2_matrix)) begin
      return 2'd0;
    end else if (log2_size == 3'(log2_matrix) + 3'd1) begin
      return 2'd1;
    end
    return 2'd2;
  endfunction

  // ---------------------------------------------------------------------------
  // Row issue
  // ---------------------------------------------------------------------------
  logic                   out_of_reset_q;
  logic                   busy_q;
  logic        [     1:0] row_q;
  dtq_wt_req_t            req_q;
  logic                   issue_flat;
  logic                   issue_last;
  logic                   accept;
  logic        [PosW-1:0] issue_y;
  logic        [     1:0] issue_span;
  logic        [     1:0] issue_rows;

  assign issue_flat  = flat_list(req_q.ts, req_q.scaling_id);
  assign issue_last  = busy_q && (issue_flat || ((row_q + issue_rows) == '0));
  assign req_ready_o = out_of_reset_q && (!busy_q || issue_last);
  assign accept      = req_valid_i && req_ready_o;
  assign issue_y     = {req_q.cg_y, row_q};
  assign issue_span  = row_span(matrix_log2(req_q.scaling_id), req_q.log2h);
  assign issue_rows  = 2'((3'd1 << issue_span) & 3'd3);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
      busy_q         <= 1'b0;
      row_q          <= '0;
    end else begin
      out_of_reset_q <= 1'b1;
      if (accept) begin
        busy_q <= 1'b1;
        row_q  <= '0;
      end else if (issue_last) begin
        busy_q <= 1'b0;
      end else if (busy_q) begin
        row_q <= row_q + issue_rows;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      req_q <= req_i;
    end
  end

  assign sl_rd_en_o   = busy_q && !issue_flat;
  assign sl_rd_bank_o = req_q.bank;
  assign sl_rd_id_o   = req_q.scaling_id;
  assign sl_rd_row_o  = matrix_index(issue_y, matrix_log2(req_q.scaling_id), req_q.log2h);

  // ---------------------------------------------------------------------------
  // Row data
  // ---------------------------------------------------------------------------
  logic                              data_valid_q;
  logic                              data_last_q;
  logic                              data_flat_q;
  logic [          1:0]              data_row_q;
  logic [          1:0]              data_span_q;
  logic                              dc_here;
  logic                              data_bank_q;
  logic [          4:0]              data_id_q;
  logic [          2:0]              data_log2w_q;
  logic [   CgPosW-1:0]              data_cg_x_q;
  logic [   CgPosW-1:0]              data_cg_y_q;
  logic [ RowCoefs-1:0][WeightW-1:0] row_weight;
  logic [TileCoefs-1:0][WeightW-1:0] tile_q;
  logic [TileCoefs-1:0][WeightW-1:0] tile_merged;
  logic                              resp_valid_q;
  logic [TileCoefs-1:0][WeightW-1:0] resp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q <= 1'b0;
      data_last_q  <= 1'b0;
    end else begin
      data_valid_q <= busy_q;
      data_last_q  <= issue_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (busy_q) begin
      data_flat_q <= issue_flat;
      data_row_q  <= row_q;
      data_span_q <= issue_span;
      data_bank_q  <= req_q.bank;
      data_id_q    <= req_q.scaling_id;
      data_log2w_q <= req_q.log2w;
      data_cg_x_q  <= req_q.cg_x;
      data_cg_y_q  <= req_q.cg_y;
    end
  end

  always_comb begin
    logic [PosW-1:0] x;
    logic [     2:0] column;
    for (int unsigned xi = 0; xi < RowCoefs; xi++) begin
      x              = {data_cg_x_q, 2'(xi)};
      column         = matrix_index(x, matrix_log2(data_id_q), data_log2w_q);
      row_weight[xi] = sl_rd_data_i[column*WeightW+:WeightW];
    end
  end

  // The DC value replaces position (0, 0) only, after the row is replicated
  assign dc_here = (data_id_q >= FirstDcId) && (data_cg_x_q == '0) && (data_cg_y_q == '0) &&
                   (data_row_q == '0);

  // Flat tiles arrive as one row op holding all sixteen weights
  always_comb begin
    tile_merged = tile_q;
    if (data_flat_q) begin
      tile_merged = {TileCoefs{WeightW'(16)}};
    end else begin
      for (int unsigned r = 0; r < RowCoefs; r++) begin
        if ((2'(r) >> data_span_q) == (data_row_q >> data_span_q)) begin
          tile_merged[r*RowCoefs+:RowCoefs] = row_weight;
        end
      end
      if (dc_here) begin
        tile_merged[0] = sl_dc_i[data_bank_q][data_id_q];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_valid_q) begin
      tile_q <= tile_merged;
    end
    if (data_valid_q && data_last_q) begin
      resp_q <= tile_merged;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_valid_q <= 1'b0;
    end else begin
      resp_valid_q <= data_valid_q && data_last_q;
    end
  end

  assign resp_valid_o = resp_valid_q;
  assign resp_o       = resp_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `DTQ_ASSERT_KNOWN(RespValidKnown, resp_valid_o)
  `DTQ_ASSERT_KNOWN(ReadyKnown, req_ready_o)
  `DTQ_ASSERT(NoAcceptWhileBusy, accept |-> (!busy_q || issue_last))
  `DTQ_ASSERT(RowsInMatrix, sl_rd_en_o |-> (4'(sl_rd_row_o) < (4'd1 << matrix_log2(sl_rd_id_o))))
  `DTQ_COVER(ListRequest, accept && !flat_list(req_i.ts, req_i.scaling_id))
  `DTQ_COVER(BackToBackFlat, accept && busy_q && issue_flat)

endmodule
