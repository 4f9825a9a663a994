// =============================================================================
// tm_crc32.vh : reflected CRC-32 over one byte
// =============================================================================
// Included inside a module body, so it carries no include guard.

function [31:0] crc_byte;
  input [31:0] crc;
  input [7:0] data;
  integer i;
  reg [31:0] c;
  begin
    c = crc;
    for (i = 0; i < 8; i = i + 1) begin
      c = (c >> 1) ^ (32'hEDB88320 & {32{c[0] ^ data[i]}});
    end
    crc_byte = c;
  end
endfunction
