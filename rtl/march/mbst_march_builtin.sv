module mbst_march_builtin (
    input mbst_pkg::macro_class_e i_class,
    input logic [mbst_pkg::UCODE_ADDR_W-1:0] i_index,
    output mbst_pkg::march_instr_t o_instr
);

  import mbst_pkg::*;

  function automatic march_op_t write_op(input logic invert, input logic [1:0] plane);
    march_op_t op;
    op.action = ACTION_WRITE;
    op.invert = invert;
    op.mode   = plane;
    return op;
  endfunction

  function automatic march_op_t read_op(input logic invert, input logic [1:0] plane);
    march_op_t op;
    op.action = ACTION_READ;
    op.invert = invert;
    op.mode   = plane;
    return op;
  endfunction

  function automatic march_op_t search_op(input logic invert, input search_outcome_e outcome);
    march_op_t op;
    op.action = ACTION_SEARCH;
    op.invert = invert;
    op.mode   = outcome;
    return op;
  endfunction

  // element i of March C- over one plane
  function automatic march_instr_t march_c(input int element, input march_element_e kind,
                                           input logic [1:0] plane);
    march_instr_t instr;
    instr = '0;
    instr.element = kind;
    case (element)
      0: begin
        instr.ops[0] = write_op(1'b0, plane);
      end
      1: begin
        instr.last_op = 3'd1;
        instr.ops[0]  = read_op(1'b0, plane);
        instr.ops[1]  = write_op(1'b1, plane);
      end
      2: begin
        instr.last_op = 3'd1;
        instr.ops[0]  = read_op(1'b1, plane);
        instr.ops[1]  = write_op(1'b0, plane);
      end
      3: begin
        instr.down = 1'b1;
        instr.last_op = 3'd1;
        instr.ops[0] = read_op(1'b0, plane);
        instr.ops[1] = write_op(1'b1, plane);
      end
      4: begin
        instr.down = 1'b1;
        instr.last_op = 3'd1;
        instr.ops[0] = read_op(1'b1, plane);
        instr.ops[1] = write_op(1'b0, plane);
      end
      default: begin
        instr.ops[0] = read_op(1'b0, plane);
      end
    endcase
    return instr;
  endfunction

  // SRAM
  function automatic march_instr_t sram_instr(input logic [UCODE_ADDR_W-1:0] index);
    march_instr_t instr;
    instr = march_c(index < 5 ? int'(index) : 5, ELEMENT_ONE_PORT, PLANE_DATA);
    instr.end_flag = index >= 5;
    return instr;
  endfunction

  // register file: March C- on both ports, then the two-port pair
  function automatic march_instr_t regfile_instr(input logic [UCODE_ADDR_W-1:0] index);
    march_instr_t instr;
    if (index < 6) begin
      instr = march_c(int'(index), ELEMENT_ONE_PORT, PLANE_DATA);
    end else begin
      instr = '0;
      instr.element = ELEMENT_TWO_PORT;
      instr.last_op = 3'd1;
      instr.down = index != 6;
      instr.ops[0] = read_op(index != 6, PLANE_DATA);
      instr.ops[1] = write_op(index == 6, PLANE_DATA);
      instr.end_flag = index != 6;
    end
    return instr;
  endfunction

  // TCAM: March C- over each plane, the two match walks, the bit walks and
  // the mask walk
  function automatic march_instr_t tcam_instr(input logic [UCODE_ADDR_W-1:0] index);
    march_instr_t instr;
    instr = '0;
    if (index < 6) begin
      instr = march_c(int'(index), ELEMENT_TCAM, PLANE_DATA);
    end else if (index < 12) begin
      instr = march_c(int'(index) - 6, ELEMENT_TCAM, PLANE_MASK);
    end else begin
      instr.element = ELEMENT_TCAM;
      instr.solid   = 1'b1;
      case (index)
        UCODE_ADDR_W'(12): begin
          instr.last_op = 3'd1;
          instr.ops[0]  = write_op(1'b0, PLANE_DATA);
          instr.ops[1]  = write_op(1'b0, PLANE_MASK);
        end
        UCODE_ADDR_W'(13): begin
          instr.last_op = 3'd1;
          instr.ops[0]  = search_op(1'b0, OUTCOME_HIT_MULTI_BELOW);
          instr.ops[1]  = write_op(1'b1, PLANE_DATA);
        end
        UCODE_ADDR_W'(14): begin
          instr.down = 1'b1;
          instr.last_op = 3'd1;
          instr.ops[0] = write_op(1'b0, PLANE_DATA);
          instr.ops[1] = search_op(1'b0, OUTCOME_HIT_MULTI_BELOW);
        end
        UCODE_ADDR_W'(15): begin
          instr.element = ELEMENT_BIT_WALK;
          instr.solid   = 1'b0;
          instr.ops[0]  = search_op(1'b0, OUTCOME_MISS);
        end
        UCODE_ADDR_W'(16): begin
          instr.ops[0] = write_op(1'b1, PLANE_DATA);
        end
        UCODE_ADDR_W'(17): begin
          instr.element = ELEMENT_BIT_WALK;
          instr.solid   = 1'b0;
          instr.ops[0]  = search_op(1'b1, OUTCOME_MISS);
        end
        default: begin
          instr.last_op  = 3'd2;
          instr.ops[0]   = write_op(1'b1, PLANE_MASK);
          instr.ops[1]   = search_op(1'b0, OUTCOME_HIT_SINGLE);
          instr.ops[2]   = write_op(1'b0, PLANE_MASK);
          instr.end_flag = 1'b1;
        end
      endcase
    end
    return instr;
  endfunction

  always_comb begin
    case (i_class)
      MACRO_REGFILE: o_instr = regfile_instr(i_index);
      MACRO_TCAM: o_instr = tcam_instr(i_index);
      default: o_instr = sram_instr(i_index);
    endcase
  end

endmodule
