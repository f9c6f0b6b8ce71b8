// AXI4-Stream sink and message checks of the testbench

reg [31:0] sink_word[0:7];
integer sink_count;
integer sink_msgs;
integer sink_closed;
integer sink_retries;
reg sink_retry_due;
reg [31:0] sink_retry_event;
reg sink_event_known;
reg [31:0] sink_next_event;
reg sink_prev_valid;
reg sink_prev_ready;
reg [31:0] sink_prev_data;
reg sink_prev_last;
integer sink_last_word_cycle;

task sink_reset;
  begin
    sink_count = 0;
    sink_retry_due = 1'b0;
    sink_prev_valid = 1'b0;
    sink_prev_ready = 1'b0;
  end
endtask

function [31:0] message_crc(input integer words);
  integer i;
  reg [31:0] crc;
  begin
    crc = 32'hFFFFFFFF;
    for (i = 0; i < words; i = i + 1) begin
      crc = crc32_word(crc, sink_word[i]);
    end
    message_crc = crc ^ 32'hFFFFFFFF;
  end
endfunction

// Check one complete message against its own CRC, its header and the expected list
task sink_message(input integer now);
  integer i;
  reg [31:0] event_number;
  reg retry;
  reg [31:0] header;
  begin
    retry = sink_word[0][`TK_MSG_HDR_RETRY];
    header = sink_word[0] & ~(32'h1 << `TK_MSG_HDR_RETRY);
    event_number = sink_word[1];
    if (message_crc(7) !== sink_word[7]) begin
      tb_fail($sformatf("message %0d at cycle %0d: CRC word %h, own CRC-32 %h", sink_msgs, now,
                        sink_word[7], message_crc(7)));
    end
    if (header !== 32'hE5100800) begin
      tb_fail($sformatf("message %0d: header %h", sink_msgs, sink_word[0]));
    end
    if (sink_word[2][31:16] !== 16'h0 || sink_word[6][31:10] !== 22'h0) begin
      tb_fail($sformatf("message %0d: reserved bits set in %h or %h", sink_msgs, sink_word[2],
                        sink_word[6]));
    end
    if (sink_retry_due) begin
      if (!retry || event_number !== sink_retry_event) begin
        tb_fail($sformatf("message after a cut at cycle %0d is not the retry of event %0d", now,
                          sink_retry_event));
      end
      sink_retry_due = 1'b0;
      sink_retries = sink_retries + 1;
    end else if (retry) begin
      tb_fail($sformatf("message %0d has RETRY set without a cut message", sink_msgs));
    end
    if (sink_event_known && event_number !== sink_next_event) begin
      tb_fail($sformatf("message %0d: event number %0d, expected %0d", sink_msgs, event_number,
                        sink_next_event));
    end
    sink_event_known = 1'b1;
    sink_next_event = event_number + 1;

    if (!invariant_only && msg_any < 0) begin
      if (sink_msgs >= msg_exp_count) begin
        tb_fail($sformatf("unexpected message %0d at cycle %0d (event %0d)", sink_msgs, now,
                          event_number));
      end else begin
        for (i = 0; i < 8; i = i + 1) begin
          if (sink_word[i] !== msg_exp[8*sink_msgs+i] && !(i == 0 && retry) && !(i == 7 && retry)) begin
            tb_fail($sformatf("message %0d word %0d: %h, expected %h", sink_msgs, i, sink_word[i],
                              msg_exp[8*sink_msgs+i]));
          end
        end
      end
    end
    sink_msgs = sink_msgs + 1;
    if (sink_msgs % 100 == 0 || sink_msgs < 4) begin
      $display("[%0d] message %0d, event %0d", now, sink_msgs, event_number);
    end
  end
endtask

// Sample the stream at the end of a cycle
task sink_sample(input integer now, input in_reset);
  begin
    if (!in_reset && sink_prev_valid && !sink_prev_ready) begin
      if (m_axis_tvalid !== 1'b1) begin
        tb_fail($sformatf("TVALID fell without a handshake in cycle %0d", now));
      end else if (m_axis_tdata !== sink_prev_data || m_axis_tlast !== sink_prev_last) begin
        tb_fail($sformatf("TDATA or TLAST changed without a handshake in cycle %0d", now));
      end
    end
    if (in_reset) begin
      if (m_axis_tvalid === 1'b1) begin
        tb_fail($sformatf("TVALID high during the global reset in cycle %0d", now));
      end
      sink_count = 0;
      sink_retry_due = 1'b0;
    end else if (m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1) begin
      sink_last_word_cycle = now;
      if (^m_axis_tdata === 1'bx || m_axis_tlast === 1'bx) begin
        tb_fail($sformatf("unknown TDATA or TLAST in cycle %0d", now));
      end
      if (sink_count < 8) begin
        sink_word[sink_count] = m_axis_tdata;
      end
      sink_count = sink_count + 1;
      if (m_axis_tlast) begin
        if (sink_count == 8 && !(allow_cut && m_axis_tdata === (message_crc(7) ^ `TK_MSG_ABORT_XOR))) begin
          sink_message(now);
        end else if (sink_count > 1 && sink_count <= 8 &&
                     m_axis_tdata === (message_crc(sink_count - 1) ^ `TK_MSG_ABORT_XOR)) begin
          // A closing word ends a message cut by a local reset, and the retry follows
          if (!allow_cut) begin
            tb_fail($sformatf("message cut after %0d words in cycle %0d", sink_count - 1, now));
          end
          sink_closed = sink_closed + 1;
          sink_retry_due = 1'b1;
          sink_retry_event = sink_word[1];
          $display("[%0d] message cut after %0d words, closing word %h", now, sink_count - 1,
                   m_axis_tdata);
        end else begin
          tb_fail($sformatf("TLAST on word %0d in cycle %0d", sink_count - 1, now));
        end
        sink_count = 0;
      end else if (sink_count >= 8) begin
        tb_fail($sformatf("no TLAST on word 7 in cycle %0d", now));
        sink_count = 0;
      end
    end
    sink_prev_valid = (m_axis_tvalid === 1'b1) && !in_reset;
    sink_prev_ready = (m_axis_tready === 1'b1);
    sink_prev_data = m_axis_tdata;
    sink_prev_last = m_axis_tlast;
  end
endtask
