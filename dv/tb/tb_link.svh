// Link frame driver of the testbench

reg [3:0] link_seq[0:N_TOWERS-1];
reg link_off[0:N_TOWERS-1];
reg [7:0] link_frame[0:N_TOWERS*8-1];
reg link_ovr_valid[0:N_TOWERS-1];
reg [7:0] link_ovr_byte[0:N_TOWERS*8-1];
reg [1:0] link_ovr_error[0:N_TOWERS-1];

localparam LINK_ERR_NONE = 0;
localparam LINK_ERR_CRC = 1;
localparam LINK_ERR_SYNC = 2;
localparam LINK_ERR_SEQ = 3;

task link_reset;
  integer t;
  begin
    for (t = 0; t < N_TOWERS; t = t + 1) begin
      link_seq[t] = 4'd0;
      link_off[t] = 1'b0;
      link_ovr_valid[t] = 1'b0;
    end
  end
endtask

function integer link_first_sync(input integer t);
  link_first_sync = 8 + (t % 8);
endfunction

// Record the fields of the frame whose sync byte is driven in this cycle
task link_override(input integer now, input integer t, input [7:0] flags, input [7:0] x,
                   input [7:0] y, input [7:0] lo, input [7:0] hi, input [1:0] error);
  begin
    if (t < 0 || t >= N_TOWERS) begin
      tb_fail($sformatf("frame for link %0d, which does not exist", t));
    end else if (now < link_first_sync(t) || (now % 8) != (t % 8)) begin
      tb_fail($sformatf("frame of link %0d at cycle %0d is not a sync cycle", t, now));
    end else begin
      link_ovr_valid[t] = 1'b1;
      link_ovr_byte[8*t+1] = {4'h0, flags[3:0]};
      link_ovr_byte[8*t+2] = x;
      link_ovr_byte[8*t+3] = y;
      link_ovr_byte[8*t+4] = lo;
      link_ovr_byte[8*t+5] = hi;
      link_ovr_error[t] = error;
    end
  end
endtask

// Build a frame at each sync cycle and drive one byte per link per cycle
task link_drive(input integer now);
  integer t;
  integer k;
  integer b;
  reg [7:0] crc;
  reg [3:0] seq;
  reg [8*N_TOWERS-1:0] bytes;
  begin
    bytes = {8 * N_TOWERS{1'b0}};
    for (t = 0; t < N_TOWERS; t = t + 1) begin
      if (now >= link_first_sync(t)) begin
        k = (now - link_first_sync(t)) % 8;
        if (k == 0) begin
          seq = link_seq[t];
          if (link_ovr_valid[t] && link_ovr_error[t] == LINK_ERR_SEQ) begin
            seq = link_seq[t] + 4'd1;
          end
          link_seq[t] = seq + 4'd1;
          link_frame[8*t] = 8'hBC;
          for (b = 1; b < 7; b = b + 1) begin
            link_frame[8*t+b] = (link_ovr_valid[t] && b < 6) ? link_ovr_byte[8*t+b] : 8'h00;
          end
          link_frame[8*t+1] = {seq, link_frame[8*t+1][3:0]};
          crc = 8'h00;
          for (b = 1; b < 7; b = b + 1) begin
            crc = crc8_byte(crc, link_frame[8*t+b]);
          end
          link_frame[8*t+7] = crc;
          if (link_ovr_valid[t] && link_ovr_error[t] == LINK_ERR_CRC) begin
            link_frame[8*t+7] = crc ^ 8'h01;
          end
          if (link_ovr_valid[t] && link_ovr_error[t] == LINK_ERR_SYNC) begin
            link_frame[8*t] = 8'h00;
          end
          link_ovr_valid[t] = 1'b0;
        end
        if (!link_off[t]) begin
          bytes[8*t+:8] = link_frame[8*t+k];
        end
      end
    end
    link_data_i <= bytes;
  end
endtask
