module mbst_bira_chain #(
    parameter int GROUP_MACROS = mbst_pkg::GROUP_MACROS,
    parameter logic [GROUP_MACROS-1:0] SRAM_MACROS = '1,
    localparam int MACRO_INDEX_W = GROUP_MACROS > 1 ? $clog2(GROUP_MACROS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic i_start,
    output logic o_busy,
    output logic o_done,

    // repair RAM reads
    output logic o_read_req,
    output logic [MACRO_INDEX_W-1:0] o_read_macro,
    input logic i_read_grant,
    input logic i_read_valid,
    input mbst_pkg::repair_t i_read_data,

    // chain
    output logic o_rep_shift,
    output logic o_rep_data,
    output logic o_rep_update
);

  import mbst_pkg::*;

  localparam int BIT_INDEX_W = $clog2(REPAIR_W);
  localparam int FETCH_W = $clog2(GROUP_MACROS + 1);
  localparam int TOTAL_STROBES = GROUP_MACROS * REPAIR_W;

  typedef enum logic [1:0] {
    CHAIN_IDLE,
    CHAIN_FIRST,
    CHAIN_SHIFT,
    CHAIN_UPDATE
  } chain_state_e;

  chain_state_e state_r;
  logic [REPAIR_W-1:0] word_r;
  logic [REPAIR_W-1:0] next_r;
  logic next_valid_r;
  logic [BIT_INDEX_W-1:0] bit_r;
  logic [MACRO_INDEX_W-1:0] macro_r;
  logic [FETCH_W-1:0] fetch_r;
  logic request_r;
  logic waiting_r;
  logic word_end;
  logic chain_end;
  logic stall;
  logic fetch_skip;
  logic shift_r;
  logic data_r;
  logic update_r;
  logic done_r;

  assign word_end = bit_r == BIT_INDEX_W'(REPAIR_W - 1);
  assign chain_end = word_end && macro_r == MACRO_INDEX_W'(GROUP_MACROS - 1);

  // The next word is fetched while the current one shifts out. The RAM
  // arbiter answers well within one word time, so the shift never waits.
  assign stall = state_r == CHAIN_SHIFT && word_end && !chain_end && !next_valid_r;

  // Positions that are not SRAMs have no repair, so their words are not read
  // and shift out as the zeros left in the next word register.
  assign fetch_skip = !SRAM_MACROS[MACRO_INDEX_W'(fetch_r)];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= CHAIN_IDLE;
      next_valid_r <= 1'b0;
      bit_r <= '0;
      macro_r <= '0;
      fetch_r <= '0;
      request_r <= 1'b0;
      waiting_r <= 1'b0;
      shift_r <= 1'b0;
      data_r <= 1'b0;
      update_r <= 1'b0;
      done_r <= 1'b0;
    end else begin
      shift_r  <= 1'b0;
      update_r <= 1'b0;
      done_r   <= 1'b0;

      // fetch
      if (request_r && i_read_grant) begin
        request_r <= 1'b0;
        waiting_r <= 1'b1;
      end
      if (waiting_r && i_read_valid) begin
        waiting_r <= 1'b0;
        if (state_r != CHAIN_FIRST) begin
          next_valid_r <= 1'b1;
        end
      end
      if (state_r == CHAIN_SHIFT && !request_r && !waiting_r && !next_valid_r
          && fetch_r != FETCH_W'(GROUP_MACROS)) begin
        request_r <= !fetch_skip;
        next_valid_r <= fetch_skip;
        fetch_r <= fetch_r + 1'b1;
      end

      case (state_r)
        CHAIN_IDLE: begin
          if (i_start) begin
            state_r <= SRAM_MACROS[0] ? CHAIN_FIRST : CHAIN_SHIFT;
            request_r <= SRAM_MACROS[0];
            fetch_r <= FETCH_W'(1);
            next_valid_r <= 1'b0;
            bit_r <= '0;
            macro_r <= '0;
          end
        end
        CHAIN_FIRST: begin
          if (waiting_r && i_read_valid) begin
            state_r <= CHAIN_SHIFT;
          end
        end
        CHAIN_SHIFT: begin
          if (!stall) begin
            shift_r <= 1'b1;
            data_r  <= word_r[0];
            if (chain_end) begin
              state_r <= CHAIN_UPDATE;
            end else if (word_end) begin
              bit_r <= '0;
              macro_r <= macro_r + 1'b1;
              next_valid_r <= 1'b0;
            end else begin
              bit_r <= bit_r + 1'b1;
            end
          end
        end
        CHAIN_UPDATE: begin
          update_r <= 1'b1;
          done_r   <= 1'b1;
          state_r  <= CHAIN_IDLE;
        end
        default: state_r <= CHAIN_IDLE;
      endcase
    end
  end

  // shift registers
  always_ff @(posedge i_clk) begin
    if (state_r == CHAIN_IDLE && i_start) begin
      word_r <= '0;
    end else if (state_r == CHAIN_FIRST && waiting_r && i_read_valid) begin
      word_r <= i_read_data;
    end else if (state_r == CHAIN_SHIFT && !stall) begin
      word_r <= word_end ? next_r : word_r >> 1;
    end
    if (state_r != CHAIN_FIRST && waiting_r && i_read_valid) begin
      next_r <= i_read_data;
    end else if ((state_r == CHAIN_IDLE && i_start) || (state_r == CHAIN_SHIFT && !stall && word_end)) begin
      next_r <= '0;
    end
  end

  assign o_busy = state_r != CHAIN_IDLE;
  assign o_done = done_r;
  assign o_read_req = request_r;
  assign o_read_macro = MACRO_INDEX_W'(fetch_r - 1'b1);
  assign o_rep_shift = shift_r;
  assign o_rep_data = data_r;
  assign o_rep_update = update_r;

`ifndef SYNTHESIS
  // a started shift runs to its update without a gap
  logic [$clog2(TOTAL_STROBES+1)-1:0] strobes_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || update_r) begin
      strobes_r <= '0;
    end else if (shift_r) begin
      strobes_r <= strobes_r + 1'b1;
    end
  end

  a_no_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shift_r && strobes_r != ($bits(
      strobes_r
  ))'(TOTAL_STROBES - 1) |=> shift_r)
  else $error("mbst_bira_chain: chain shift interrupted");

  a_update_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shift_r && strobes_r == ($bits(
      strobes_r
  ))'(TOTAL_STROBES - 1) |=> update_r)
  else $error("mbst_bira_chain: update missing after the last strobe");

  a_update_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) update_r |-> strobes_r == ($bits(
      strobes_r
  ))'(TOTAL_STROBES))
  else $error("mbst_bira_chain: update after a partial shift");

  a_no_stall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !stall)
  else $error("mbst_bira_chain: next repair word late");

  a_read_sram :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_read_req |-> SRAM_MACROS[o_read_macro])
  else $error("mbst_bira_chain: repair RAM read for a position that is not an SRAM");

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == CHAIN_IDLE)
  else $error("mbst_bira_chain: start while shifting");
`endif

endmodule
