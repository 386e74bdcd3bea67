// Cover points of the regeneration: spans clipped at either end of the frame.
module rdm_ra_can_cov (
    input logic clk,
    input logic rst_n,
    input logic span_cut_low,
    input logic span_cut_high
);

  // SPAN CLIPPED
  c_span_clipped_at_start :
  cover property (@(posedge clk) disable iff (!rst_n) span_cut_low);
  c_span_clipped_at_end :
  cover property (@(posedge clk) disable iff (!rst_n) span_cut_high);

endmodule

bind rdm_ra_can_regen rdm_ra_can_cov u_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .span_cut_low (state == RG_SPAN && lo_raw < 0),
    .span_cut_high(state == RG_SPAN && hi_raw >= WIDE_W'(frame_len))
);
