module mbst_formal_jtag_tap_clock (
    input  logic i_tck,
    output logic o_first,
    output logic o_tck_past
);

  logic first_r = 1'b1;
  logic tck_r;

  // solver steps
  always_ff @($global_clock) begin
    first_r <= 1'b0;
    tck_r   <= i_tck;
  end

  assign o_first = first_r;
  assign o_tck_past = tck_r;

endmodule
