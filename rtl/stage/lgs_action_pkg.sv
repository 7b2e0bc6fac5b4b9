package lgs_action_pkg;

  import lgs_pkg::*;

  // slot pipeline: read, operands, compute, insert
  localparam int unsigned SlotLatency = 4;
  // slot results are registered once more before the write-back slices
  localparam int unsigned AluLatency = SlotLatency + 2;

  // write-back slices, 512 container bits each
  localparam int unsigned SliceBits = 512;
  localparam int unsigned SlicesB = NumB * 8 / SliceBits;
  localparam int unsigned SlicesH = NumH * 16 / SliceBits;
  localparam int unsigned SlicesW = NumW * 32 / SliceBits;

  localparam int unsigned CntCount = 64;
  localparam int unsigned CntIdxW = $clog2(CntCount);

  typedef logic [CntCount-1:0] lgs_cnt_sel_t;

  // class 3 reads zero
  function automatic logic [31:0] lgs_class_value(lgs_cnt_class_e cls, logic [7:0] b_value,
                                                  logic [15:0] h_value, logic [31:0] w_value);
    unique case (cls)
      CntB:    return {24'b0, b_value};
      CntH:    return {16'b0, h_value};
      CntW:    return w_value;
      default: return '0;
    endcase
  endfunction

endpackage
