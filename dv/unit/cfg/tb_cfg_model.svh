// Register model of the configuration set

localparam int WORDS = 448;

// Field masks by word index
function automatic bit [31:0] model_mask(int i);
  if (i == 0) return 32'h0000_0003;
  if (i == 1) return 32'h0000_00FF;
  if (i == 2) return 32'h3F3F_3F3F;
  if (i == 3) return 32'h0000_010F;
  if (i == 4) return 32'h0000_007F;
  if (i == 5) return 32'h00FF_FFFF;
  if (i == 6) return 32'h0000_FFFF;
  if (i == 7) return 32'h07FF_FFFF;
  if (i == 8) return 32'h00FF_FFFF;
  if (i == 9) return 32'h0000_FFFF;
  if (i >= 10 && i <= 14) return 32'h00FF_FFFF;
  if (i == 15) return 32'h0000_0001;
  if (i == 16) return 32'hFFFF_FF0F;
  if (i >= 'h40 && i < 'h48) return (i % 2 == 0) ? 32'h3F01_FFFF : 32'hFFFF_FFFF;
  if (i >= 'h60 && i < 'h80) return 32'hFFFF_FFFF;
  if (i >= 'h80 && i < 'hA0) return 32'hFFFF_FFFF;
  if (i >= 'hA0 && i < 'hC0) return (i % 2 == 0) ? 32'hFFFF_FFFF : 32'h0000_0F0F;
  if (i == 'hC0) return 32'hFFFF_FFFF;
  if (i == 'hC1) return 32'h0000_0F0F;
  if (i >= 'hD0 && i < 'hE0) return 32'h0000_003F;
  if (i >= 'hE0 && i < 'hEB) return 32'h0000_FFFF;
  if (i >= 'h100 && i < 'h1C0) return (i % 2 == 0) ? 32'h33FF_33FF : 32'hFFFF_003F;
  return 32'd0;
endfunction

// Reset values from the register tables
function automatic bit [31:0] model_default(int i);
  bit [31:0] mode0[4] = '{32'h0701_8010, 32'h3100_8010, 32'h0500_C030, 32'h0701_8010};
  bit [31:0] mode1[4] = '{32'h0060_0007, 32'h0060_0018, 32'h00C0_0003, 32'h0030_0007};
  bit [31:0] eng[10] = '{
      32'h4,
      32'h2,
      32'h10,
      32'h0,
      32'h10001,
      32'h2,
      32'h40,
      32'h0,
      32'h80,
      32'h0
  };
  case (i)
    0: return 0;
    1: return 192;
    2: return {8'd8, 8'd8, 8'd4, 8'd8};
    3: return 4;
    4: return 2;
    7: return 96000000;
    8: return 4800;
    9: return 4096;
    10: return 1000;
    11: return 500;
    14: return 9600;
    15: return 1;
    16: return {24'h100000, 8'h04};
    default: ;
  endcase
  if (i >= 'h40 && i < 'h48) return (i % 2 == 0) ? mode0[(i-'h40)/2] : mode1[(i-'h40)/2];
  if (i >= 'h80 && i < 'h8A) return eng[i-'h80];
  if (i >= 'hA0 && i < 'hC0) return (i % 2 == 0) ? 32'd64 : 32'h0203;
  if (i == 'hC0) return 32'd32;
  if (i == 'hC1) return 32'h0203;
  if (i >= 'hE0 && i < 'hEB) return 32'd4096;
  if (i >= 'h100 && i < 'h1C0)
    return (i % 2 == 0) ? 32'h0082_0082 : (32'd1 << (16 + ((i - 'h100) / 2) % 16));
  return 0;
endfunction

// Range check of one word against the image it belongs to
function automatic bit model_in_range(int i, bit [31:0] img[WORDS]);
  bit [31:0] w = img[i];
  bit ok = 1;
  case (i)
    1: ok = w[7:0] >= 96;
    2:
    for (int f = 0; f < 4; f++) begin
      int v = (w >> (8 * f)) & 'h3F;
      if (v < 1 || v > 32) ok = 0;
    end
    3: ok = w[3:0] >= 1;
    7: ok = w[26:0] >= 1024;
    8:
    ok = (64'(w[23:0]) * 4) < 64'(img[7][26:0]) && 64'(img[7][26:0]) + 64'(w[23:0]) < 64'(1) << 27;
    9: ok = w[15:0] >= 16;
    11: ok = w[23:0] <= img[10][23:0];
    13: ok = w[23:0] >= img[12][23:0];
    default: ;
  endcase
  if (i >= 'hD0 && i < 'hE0) ok = w[5:0] <= 48;
  if (i >= 'hE0 && i < 'hEB) ok = w[15:0] >= 64;
  if (i >= 'h100 && i < 'h1C0 && i % 2 == 0)
    ok = w[3:0] != 0 && w[19:16] != 0 && w[13:12] != 3 && w[29:28] != 3;
  if (i >= 'h100 && i < 'h1C0 && i % 2 == 1) ok = w[5:0] <= 48;
  return ok;
endfunction

// CRC-32 as zlib computes it, bytes least significant first
function automatic bit [31:0] crc32_bytes(bit [31:0] crc, bit [7:0] data);
  crc = crc ^ {24'd0, data};
  for (int b = 0; b < 8; b++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
  return crc;
endfunction

function automatic bit [31:0] crc32_image(bit [31:0] img[WORDS]);
  bit [31:0] crc = 32'hFFFF_FFFF;
  for (int i = 0; i < WORDS; i++)
  for (int b = 0; b < 4; b++) crc = crc32_bytes(crc, img[i][8*b+:8]);
  return ~crc;
endfunction

function automatic bit [31:0] crc32_string(string s);
  bit [31:0] crc = 32'hFFFF_FFFF;
  for (int k = 0; k < s.len(); k++) crc = crc32_bytes(crc, s[k]);
  return ~crc;
endfunction
