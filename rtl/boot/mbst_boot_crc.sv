module mbst_boot_crc
  import mbst_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_valid,
    input  logic                  i_first,
    input  logic                  i_last,
    input  logic [AXI_DATA_W-1:0] i_data,
    output logic                  o_valid,
    output logic                  o_ok
);

  localparam logic [CRC_W-1:0] CRC_POLY = 32'hEDB8_8320;
  localparam logic [CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;

  // A unit is checked by running its stored crc through the register as
  // well. A good unit then always leaves this residue, so no field has to be
  // extracted or compared.
  localparam logic [CRC_W-1:0] CRC_RESIDUE = 32'hDEBB_20E3;

  // reflected crc-32, data bit 0 first
  function automatic logic [CRC_W-1:0] crc_advance(input logic [CRC_W-1:0] crc,
                                                   input logic [AXI_DATA_W-1:0] data);
    logic [CRC_W-1:0] state;
    logic feedback;
    state = crc;
    for (int b = 0; b < AXI_DATA_W; b++) begin
      feedback = state[0] ^ data[b];
      state = {1'b0, state[CRC_W-1:1]} ^ (feedback ? CRC_POLY : '0);
    end
    return state;
  endfunction

  localparam logic [CRC_W-1:0] INIT_ADVANCED = crc_advance(CRC_INIT, '0);

  logic             valid_term_r;
  logic             first_term_r;
  logic             last_term_r;
  logic [CRC_W-1:0] data_term_r;
  logic             valid_state_r;
  logic [CRC_W-1:0] state_r;
  logic [CRC_W-1:0] state_nxt;
  logic             valid_r;
  logic             ok_r;

  // data term
  // The update is linear, so the term of the beat is computed a cycle ahead
  // and only the 32-bit state feedback remains in the loop.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_term_r <= 1'b0;
      first_term_r <= 1'b0;
      last_term_r  <= 1'b0;
    end else begin
      valid_term_r <= i_valid;
      first_term_r <= i_first;
      last_term_r  <= i_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      data_term_r <= crc_advance('0, i_data);
    end
  end

  // state feedback
  assign state_nxt = (first_term_r ? INIT_ADVANCED : crc_advance(state_r, '0)) ^ data_term_r;

  // The state is reset although every record's first beat replaces it, so
  // that no unknown start value can reach the select in a netlist.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= '0;
    end else if (valid_term_r) begin
      state_r <= state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_state_r <= 1'b0;
    end else begin
      valid_state_r <= valid_term_r && last_term_r;
    end
  end

  // residue compare
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      ok_r    <= 1'b0;
    end else begin
      valid_r <= valid_state_r;
      ok_r    <= valid_state_r && (state_r == CRC_RESIDUE);
    end
  end

  assign o_valid = valid_r;
  assign o_ok    = ok_r;

`ifndef SYNTHESIS
  // a unit is four beats, first beat opens it and the last closes it
  logic [1:0] beats_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beats_seen_r <= '0;
    end else if (i_valid) begin
      beats_seen_r <= beats_seen_r + 2'd1;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_first == (beats_seen_r == 2'd0)))
  else $error("crc: first flag out of step with the beat count");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_last == (beats_seen_r == 2'd3)))
  else $error("crc: last flag out of step with the beat count");
`endif

endmodule
