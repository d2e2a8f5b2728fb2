module mbst_march_issue #(
    parameter int MEM_ADDR_WIDTH = mbst_pkg::MEM_ADDR_WIDTH,
    parameter int MEM_DATA_WIDTH = mbst_pkg::MEM_DATA_WIDTH
) (
    input logic i_clk,
    input logic i_rst_n,

    // test setup
    input logic [3:0] i_column_bits,
    input mbst_pkg::background_e i_background,
    input logic i_alternate,
    input logic [MEM_DATA_WIDTH-1:0] i_mask,

    // current operation
    input mbst_pkg::macro_class_e i_class,
    input logic [mbst_pkg::MACRO_W-1:0] i_macro,
    input mbst_pkg::march_instr_t i_instr,
    input logic [2:0] i_op_index,
    input logic i_tail,
    input logic i_pending,
    input logic [MEM_ADDR_WIDTH-1:0] i_row,
    input logic [MEM_ADDR_WIDTH-1:0] i_col,
    input logic i_at_top,
    output logic o_query,
    input logic i_issue,

    // operation stage
    output logic o_mem_en,
    output logic o_mem_we,
    output logic o_mem_rd,
    output logic o_mem_plane,
    output logic o_mem_search,
    output logic [mbst_pkg::MACRO_W-1:0] o_mem_sel,
    output logic [MEM_ADDR_WIDTH-1:0] o_mem_addr,
    output logic [MEM_ADDR_WIDTH-1:0] o_mem_rd_addr,
    output logic [MEM_DATA_WIDTH-1:0] o_mem_wdata,

    // expectation of the issued read or search
    output logic o_issue_read,
    output logic o_issue_search,
    output logic o_issue_invert,
    output logic o_issue_alternate,
    output logic o_issue_expect_hit,
    output logic o_issue_expect_multi,
    output logic o_issue_uncovered
);

  import mbst_pkg::*;

  localparam int WALK_W = $clog2(MEM_DATA_WIDTH);

  march_op_t op;
  logic two_port;
  logic tcam;
  logic walk;
  logic read;
  logic write;
  logic search;
  logic mask_plane;
  logic solid;
  logic background_invert;
  logic read_invert;
  logic write_invert;
  logic [MEM_ADDR_WIDTH-1:0] address;
  search_outcome_e outcome;

  logic prev_invert_r;
  logic [MEM_ADDR_WIDTH-1:0] prev_address_r;
  logic en_r;
  logic we_r;
  logic rd_r;
  logic plane_r;
  logic search_r;
  logic read_r;
  logic [MACRO_W-1:0] sel_r;
  macro_class_e class_r;
  logic [MEM_ADDR_WIDTH-1:0] addr_r;
  logic [MEM_ADDR_WIDTH-1:0] rd_addr_r;
  logic read_invert_r;
  logic read_alternate_r;
  logic write_invert_r;
  logic write_alternate_r;
  logic walk_r;
  logic [WALK_W-1:0] walk_bit_r;
  logic expect_hit_r;
  logic expect_multi_r;
  logic uncovered_r;
  logic [MEM_DATA_WIDTH-1:0] pattern_bits;
  logic [MEM_DATA_WIDTH-1:0] walk_bits;

  // operation decode
  assign op = i_instr.ops[i_op_index];
  assign two_port = i_instr.element == ELEMENT_TWO_PORT;
  assign tcam = i_instr.element == ELEMENT_TCAM;
  assign walk = i_instr.element == ELEMENT_BIT_WALK;
  assign outcome = search_outcome_e'(op.mode);

  always_comb begin
    read   = 1'b0;
    write  = 1'b0;
    search = 1'b0;
    case (i_instr.element)
      ELEMENT_ONE_PORT: begin
        read  = op.action == ACTION_READ;
        write = op.action != ACTION_READ;
      end
      ELEMENT_TWO_PORT: begin
        read  = !i_tail;
        write = i_pending;
      end
      ELEMENT_TCAM: begin
        read   = op.action == ACTION_READ;
        write  = op.action == ACTION_WRITE;
        search = op.action == ACTION_SEARCH;
      end
      default: begin
        search = 1'b1;
      end
    endcase
  end

  assign o_query = read || search;
  assign mask_plane = tcam && op.mode == PLANE_MASK;
  assign solid = search || (tcam && i_instr.solid);

  // data polarity
  always_comb begin
    case (i_background)
      BG_CHECKERBOARD: background_invert = i_row[0] ^ i_col[0];
      BG_ROW_STRIPE: background_invert = i_row[0];
      BG_COLUMN_STRIPE: background_invert = i_col[0];
      default: background_invert = 1'b0;
    endcase
  end

  assign address = MEM_ADDR_WIDTH'(i_row << i_column_bits) | i_col;
  assign read_invert = op.invert ^ (background_invert && !solid);
  assign write_invert = two_port ? prev_invert_r : read_invert;

  // The write of a two-port pair belongs to the address read in the cycle
  // before, so its address and polarity are kept from that read.
  always_ff @(posedge i_clk) begin
    if (i_issue && two_port && !i_tail) begin
      prev_address_r <= address;
      prev_invert_r  <= i_instr.ops[1].invert ^ background_invert;
    end
  end

  // operation stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      en_r <= 1'b0;
      we_r <= 1'b0;
      rd_r <= 1'b0;
      plane_r <= 1'b0;
      search_r <= 1'b0;
      read_r <= 1'b0;
      walk_r <= 1'b0;
    end else begin
      en_r <= i_issue && (write || (read && i_class != MACRO_REGFILE));
      we_r <= i_issue && write;
      rd_r <= i_issue && read && i_class == MACRO_REGFILE;
      plane_r <= i_issue && (read || write) && mask_plane && i_class == MACRO_TCAM;
      search_r <= i_issue && search && i_class == MACRO_TCAM;
      read_r <= i_issue && read;
      walk_r <= i_issue && walk;
    end
  end

  always_ff @(posedge i_clk) begin
    sel_r <= i_macro;
    class_r <= i_class;
    addr_r <= two_port ? prev_address_r : address;
    rd_addr_r <= address;
    read_invert_r <= read_invert;
    read_alternate_r <= i_alternate && !solid;
    write_invert_r <= write_invert;
    write_alternate_r <= i_alternate && !solid;
    walk_bit_r <= WALK_W'(i_col);
    expect_hit_r <= outcome != OUTCOME_MISS;
    expect_multi_r <= outcome == OUTCOME_HIT_MULTI || (outcome == OUTCOME_HIT_MULTI_BELOW && !i_at_top);
    uncovered_r <= i_class != MACRO_SRAM;
  end

  // write data and search key
  function automatic logic [MEM_DATA_WIDTH-1:0] odd_bits();
    logic [MEM_DATA_WIDTH-1:0] bits;
    for (int bit_index = 0; bit_index < MEM_DATA_WIDTH; bit_index++) begin
      bits[bit_index] = bit_index % 2 == 1;
    end
    return bits;
  endfunction

  localparam logic [MEM_DATA_WIDTH-1:0] ODD_BITS = odd_bits();

  assign pattern_bits = (ODD_BITS & {MEM_DATA_WIDTH{write_alternate_r}})
      ^ {MEM_DATA_WIDTH{write_invert_r}};
  assign walk_bits = walk_r ? MEM_DATA_WIDTH'(1) << walk_bit_r : '0;

  assign o_mem_en = en_r;
  assign o_mem_we = we_r;
  assign o_mem_rd = rd_r;
  assign o_mem_plane = plane_r;
  assign o_mem_search = search_r;
  assign o_mem_sel = sel_r;
  assign o_mem_addr = addr_r;
  assign o_mem_rd_addr = rd_addr_r;
  assign o_mem_wdata = (pattern_bits ^ walk_bits) & i_mask & {MEM_DATA_WIDTH{we_r || search_r}};

  assign o_issue_read = read_r;
  assign o_issue_search = search_r;
  assign o_issue_invert = read_invert_r;
  assign o_issue_alternate = read_alternate_r;
  assign o_issue_expect_hit = expect_hit_r;
  assign o_issue_expect_multi = expect_multi_r;
  assign o_issue_uncovered = uncovered_r;

  // instruction fields the engine sequences
  logic unused_fields;
  assign unused_fields = ^{i_instr.end_flag, i_instr.last_op, i_instr.down};

`ifndef SYNTHESIS
  // collar rules of the classes
  a_regfile_write_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mem_en && class_r == MACRO_REGFILE |-> o_mem_we)
  else $error("mbst_march_issue: register file strobed without a write");

  a_tcam_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mem_search || o_mem_plane |-> class_r == MACRO_TCAM)
  else $error("mbst_march_issue: search or plane select on a position that is not a TCAM");

  a_regfile_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mem_rd |-> class_r == MACRO_REGFILE)
  else $error("mbst_march_issue: read port strobe on a position that is not a register file");

  a_plane_with_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mem_plane |-> o_mem_en)
  else $error("mbst_march_issue: plane select without a strobe");

  a_regfile_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mem_rd && o_mem_we |-> o_mem_rd_addr != o_mem_addr)
  else $error("mbst_march_issue: read and write of one register file word in a cycle");

  a_one_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_mem_en, o_mem_search}
  ) && !(o_mem_rd && o_mem_search) && !(o_mem_rd && o_mem_en && !o_mem_we))
  else $error("mbst_march_issue: strobes combined that the collar cannot take");
`endif

endmodule
