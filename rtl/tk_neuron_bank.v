// Weight macro with SEC-DED and scrub write-back

`include "tk_defs.vh"

module tk_neuron_bank #(
    parameter N_ROWS = `TK_BANK_ROWS
) (
    input clk,
    input rst_n,
    input local_rst_i,
    input init_i,
    input [`TK_TICK_W-1:0] slot_next_i,
    input [`TK_TICK_W-1:0] dec_slot_i,
    input host_go_i,
    input [`TK_ROW_DATA_W+`TK_ROW_CHECK_W-1:0] host_code_i,
    output [`TK_ROW_DATA_W-1:0] data_o,
    output [`TK_ROW_DATA_W+`TK_ROW_CHECK_W-1:0] code_o,
    output single_o,
    output double_o,
    output row_marked_o,
    output marked_o,
    output corrected_o,
    output new_mark_o,
    output mismatch_o
);

  localparam DW = `TK_ROW_DATA_W;
  localparam CODE_W = `TK_ROW_DATA_W + `TK_ROW_CHECK_W;
  localparam SW = `TK_TICK_W;
  localparam AW = $clog2(`TK_MACRO_DEPTH);
  localparam [AW-SW-1:0] BANK_SELECT = {(AW - SW) {1'b0}};

  // Macro port registers. The write enable and address are triplicated, because an upset in
  // either would write a stale or misplaced row that passes ECC. The write word is a code word.
  wire we_reg;
  wire [SW-1:0] addr_reg;
  reg [`TK_ROW_W-1:0] wdata_reg;
  wire [`TK_ROW_W-1:0] ram_rdata;

  tk_ram_sp #(
      .DEPTH    (`TK_MACRO_DEPTH),
      .WIDTH    (`TK_ROW_W),
      .USE_MACRO(1)
  ) u_ram (
      .clk    (clk),
      .en_i   (1'b1),
      .we_i   (we_reg),
      .addr_i ({BANK_SELECT, addr_reg}),
      .wdata_i(wdata_reg),
      .rdata_o(ram_rdata)
  );

  // Register the macro output before decoding
  reg [CODE_W-1:0] read_reg;

  always @(posedge clk) begin
    read_reg <= ram_rdata[CODE_W-1:0];
  end

  // Correct the row
  wire [DW-1:0] dec_data;
  wire dec_single;
  wire dec_double;

  tk_secded_dec #(
      .DATA_W(DW)
  ) u_dec (
      .code_i      (read_reg),
      .data_o      (dec_data),
      .single_err_o(dec_single),
      .double_err_o(dec_double)
  );

  reg [DW-1:0] data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      data_reg <= {DW{1'b0}};
    end else begin
      data_reg <= dec_data;
    end
  end

  // Keep a coded copy of the row beside the decoded one. The write-back and the host read are
  // taken from it, so one upset of the decoded register cannot reach the memory or NN_RDATA.
  // An uncorrectable word is kept as read, which the write-back never takes.
  wire [CODE_W-1:0] clean_code;
  wire [CODE_W-1:0] zero_code;
  reg [CODE_W-1:0] code_reg;

  tk_secded_enc #(
      .DATA_W(DW)
  ) u_enc_read (
      .data_i(dec_data),
      .code_o(clean_code)
  );

  tk_secded_enc #(
      .DATA_W(DW)
  ) u_enc_zero (
      .data_i({DW{1'b0}}),
      .code_o(zero_code)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      code_reg <= zero_code;
    end else if (dec_double) begin
      code_reg <= read_reg;
    end else begin
      code_reg <= clean_code;
    end
  end

  // Triplicate the correctable flag, because an upset would count a false correction
  wire single_reg;
  wire single_mismatch;

  tk_tmr_reg #(
      .WIDTH(1)
  ) u_single (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (dec_single && !init_i),
      .q_o       (single_reg),
      .mismatch_o(single_mismatch)
  );

  // Triplicate the uncorrectable flag, the row marks and the mark pulse, because an upset in
  // any of them would log a false WEIGHT_ECC or leave the row marked until the host rewrites it
  wire double_reg;
  wire double_mismatch;

  tk_tmr_reg #(
      .WIDTH(1)
  ) u_double (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (dec_double && !init_i),
      .q_o       (double_reg),
      .mismatch_o(double_mismatch)
  );

  // Uncorrectable row marks
  wire [`TK_BANK_ROWS-1:0] mark_reg;
  reg  [`TK_BANK_ROWS-1:0] mark_next;
  localparam [`TK_TICK_W:0] ROWS_USED = N_ROWS;
  wire dec_row_used = ({1'b0, dec_slot_i} < ROWS_USED);
  wire row_marked = mark_reg[dec_slot_i];
  wire mark_set = double_reg && dec_row_used && !row_marked;
  wire mark_mismatch;

  integer r;

  always @* begin
    for (r = 0; r < `TK_BANK_ROWS; r = r + 1) begin
      if (host_go_i && slot_next_i == r[SW-1:0]) begin
        mark_next[r] = 1'b0;
      end else if (mark_set && dec_slot_i == r[SW-1:0]) begin
        mark_next[r] = 1'b1;
      end else begin
        mark_next[r] = mark_reg[r];
      end
    end
  end

  tk_tmr_reg #(
      .WIDTH(`TK_BANK_ROWS)
  ) u_mark (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (mark_next),
      .q_o       (mark_reg),
      .mismatch_o(mark_mismatch)
  );

  // Hold one corrected row for its slot in the next tick, unless the row is marked. The valid
  // flag and slot are triplicated, because an upset would write the row back stale or into
  // another slot. The held row is a code word.
  wire scrub_valid_reg;
  wire [SW-1:0] scrub_slot_reg;
  reg [CODE_W-1:0] scrub_code_reg;
  wire scrub_hit = scrub_valid_reg && (scrub_slot_reg == slot_next_i);
  wire scrub_load = single_reg && !double_reg && !row_marked && (!scrub_valid_reg || scrub_hit);
  reg scrub_valid_next;
  wire scrub_mismatch;

  always @* begin
    if (local_rst_i) begin
      scrub_valid_next = 1'b0;
    end else if (scrub_load) begin
      scrub_valid_next = 1'b1;
    end else if (scrub_hit) begin
      scrub_valid_next = 1'b0;
    end else begin
      scrub_valid_next = scrub_valid_reg;
    end
  end

  tk_tmr_reg #(
      .WIDTH(SW + 1)
  ) u_scrub (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({scrub_valid_next, scrub_load ? dec_slot_i : scrub_slot_reg}),
      .q_o       ({scrub_valid_reg, scrub_slot_reg}),
      .mismatch_o(scrub_mismatch)
  );

  always @(posedge clk) begin
    if (scrub_load) begin
      scrub_code_reg <= code_reg;
    end
  end

  // Drive the macro: init, host write, then write-back
  wire port_mismatch;

  tk_tmr_reg #(
      .WIDTH(SW + 1)
  ) u_port (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({init_i || host_go_i || scrub_hit, slot_next_i}),
      .q_o       ({we_reg, addr_reg}),
      .mismatch_o(port_mismatch)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      wdata_reg <= {`TK_ROW_W{1'b0}};
    end else begin
      if (init_i) begin
        wdata_reg <= {1'b0, zero_code};
      end else if (host_go_i) begin
        wdata_reg <= {1'b0, host_code_i};
      end else begin
        wdata_reg <= {1'b0, scrub_code_reg};
      end
    end
  end

  // Event pulses for the counters. A correction counts at its write-back, which the zero sweep
  // and a host write of the slot take over.
  wire scrub_write = scrub_hit && !init_i && !host_go_i;
  wire corrected_reg;
  wire new_mark_reg;
  wire corrected_mismatch;
  wire new_mark_mismatch;

  tk_tmr_reg #(
      .WIDTH(1)
  ) u_corrected (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (scrub_write),
      .q_o       (corrected_reg),
      .mismatch_o(corrected_mismatch)
  );

  tk_tmr_reg #(
      .WIDTH(1)
  ) u_new_mark (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (mark_set),
      .q_o       (new_mark_reg),
      .mismatch_o(new_mark_mismatch)
  );

  // Pass the triplet mismatches on unregistered, so that the layer counts them in the same cycle
  // as its own triplets
  wire any_mismatch = single_mismatch || double_mismatch || mark_mismatch || scrub_mismatch ||
      port_mismatch || corrected_mismatch || new_mark_mismatch;

  // The stored word leaves its top bit zero
  wire unused_top = ram_rdata[`TK_ROW_W-1];

  assign data_o = data_reg;
  assign code_o = code_reg;
  assign single_o = single_reg;
  assign double_o = double_reg;
  assign row_marked_o = row_marked;
  assign marked_o = |mark_reg;
  assign corrected_o = corrected_reg;
  assign new_mark_o = new_mark_reg;
  assign mismatch_o = any_mismatch;

endmodule
