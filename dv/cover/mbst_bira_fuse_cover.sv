module mbst_bira_fuse_cover
  import mbst_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input fuse_reject_t reject,
  input macro_class_e check_class_r
);

  logic fields_good;

  assign fields_good = !reject.crc && !reject.reserved && !reject.column && !reject.row;

  // dropped fuse words by reason, a good CRC beside each field check
  cp_fuse_reject_crc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    reject.crc);
  cp_fuse_reject_reserved :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    reject.reserved && !reject.crc);
  cp_fuse_reject_column :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    reject.column && !reject.crc);
  cp_fuse_reject_row :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    reject.row && !reject.crc);
  cp_fuse_reject_conflict :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    reject.conflict);

  // a word for a register file and for a TCAM position, every other field good
  cp_fuse_reject_regfile :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    reject.macro && fields_good && check_class_r == MACRO_REGFILE);
  cp_fuse_reject_tcam :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    reject.macro && fields_good && check_class_r == MACRO_TCAM);

endmodule
