// =============================================================================
// tm_reg_write.vh : byte-masked register write and address hit
// =============================================================================
// Included inside a register block after its strb_mask and wd, so it carries
// no include guard. The block undefines TM_WRITE at its end.

// byte-masked update of the field at bits hi:lo of the write data
`define TM_WRITE(old, hi, lo) (((old) & ~strb_mask[hi:lo]) | (wd[hi:lo] & strb_mask[hi:lo]))

function wr_hit;
  input fire;
  input [15:0] address;
  input [15:0] target;
  begin
    wr_hit = fire & (address == target);
  end
endfunction
