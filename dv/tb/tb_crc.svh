// CRC functions of the testbench

// Advance a CRC-8 (polynomial 0x07, no reflection) by one byte
function [7:0] crc8_byte(input [7:0] crc, input [7:0] data);
  integer i;
  reg [7:0] c;
  begin
    c = crc ^ data;
    for (i = 0; i < 8; i = i + 1) begin
      c = c[7] ? ((c << 1) ^ 8'h07) : (c << 1);
    end
    crc8_byte = c;
  end
endfunction

// Advance a reflected CRC-32 (zlib) by one word, least significant byte first
function [31:0] crc32_word(input [31:0] crc, input [31:0] data);
  integer i;
  reg [31:0] c;
  begin
    c = crc;
    for (i = 0; i < 32; i = i + 1) begin
      c = (c[0] ^ data[i]) ? ((c >> 1) ^ 32'hEDB88320) : (c >> 1);
    end
    crc32_word = c;
  end
endfunction
