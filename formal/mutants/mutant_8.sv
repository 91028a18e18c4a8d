module fme_mutant_8_miter
  import fme_pkg::*;
  import fme_window_pkg::*;
(
    input logic   clk,
    input seq_t   seq,
    input coord_t cx,
    input coord_t cy,
    input coord_t last_col,
    input coord_t reach
);

  // the window's last needed item of a CTU, as drawn and as mutated
  function automatic fill_pos_t need_original(seq_t seq, coord_t cx, coord_t cy, coord_t last_col,
                                              coord_t reach);
    fill_pos_t need;
    need = '{valid: 1'b1, seq: seq, step: cy, col: cx};
    if (CTU_COUNT_W'(cx) + CTU_COUNT_W'(reach) > CTU_COUNT_W'(last_col)) begin
      need.col = last_col;
    end else begin
      need.col = cx + reach;
    end
    return need;
  endfunction

  function automatic fill_pos_t need_mutated(seq_t seq, coord_t cx, coord_t cy, coord_t last_col,
                                             coord_t reach);
    fill_pos_t need;
    need = '{valid: 1'b1, seq: seq, step: cy, col: cx};
    if (CTU_COUNT_W'(cx) + CTU_COUNT_W'(reach) >= CTU_COUNT_W'(last_col)) begin
      need.col = last_col;
    end else begin
      need.col = cx + reach;
    end
    return need;
  endfunction

  always_ff @(posedge clk) begin
    assert (need_original(seq, cx, cy, last_col, reach) == need_mutated(seq, cx, cy, last_col, reach));
  end

endmodule
