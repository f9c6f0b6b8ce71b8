// Log FIFO with SEC-DED entries

module tk_log_fifo #(
    parameter WIDTH = 56,
    parameter DEPTH = 32
) (
    input clk,
    input rst_n,
    input push_i,
    input [WIDTH-1:0] push_data_i,
    output full_o,
    input pop_i,
    output [WIDTH-1:0] pop_data_o,
    output pop_corrected_o,
    output pop_uncorr_o,
    output empty_o,
    output [$clog2(DEPTH+1)-1:0] level_o,
    output scrub_corrected_o,
    output mismatch_o
);

  `include "tk_secded_width.vh"

  localparam PTR_W = $clog2(DEPTH);
  localparam LEVEL_W = $clog2(DEPTH + 1);
  localparam CODE_W = WIDTH + tk_secded_chk_w(WIDTH);
  localparam STATE_W = 2 * PTR_W + LEVEL_W;
  localparam WALK_W = 2 * PTR_W + 2;

  generate
    if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
      $error("tk_log_fifo needs a power-of-two DEPTH of at least 2");
    end
  endgenerate

  // Pointers and level in one triplet
  wire [STATE_W-1:0] state_q;
  wire [PTR_W-1:0] wr_ptr = state_q[0+:PTR_W];
  wire [PTR_W-1:0] rd_ptr = state_q[PTR_W+:PTR_W];
  wire [LEVEL_W-1:0] level = state_q[2*PTR_W+:LEVEL_W];
  reg [LEVEL_W-1:0] level_next;
  wire do_push;
  wire do_pop;
  wire state_mismatch;

  // Accept a push when full only beside a pop
  assign empty_o = level == {LEVEL_W{1'b0}};
  assign full_o  = level[LEVEL_W-1];
  assign do_pop  = pop_i & ~empty_o;
  assign do_push = push_i & (~full_o | do_pop);

  always @(*) begin
    level_next = level;
    if (do_push && !do_pop) begin
      level_next = level + 1'b1;
    end else if (do_pop && !do_push) begin
      level_next = level - 1'b1;
    end
  end

  wire [PTR_W-1:0] wr_ptr_next = do_push ? wr_ptr + 1'b1 : wr_ptr;
  wire [PTR_W-1:0] rd_ptr_next = do_pop ? rd_ptr + 1'b1 : rd_ptr;

  tk_tmr_reg #(
      .WIDTH(STATE_W)
  ) u_state (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({level_next, rd_ptr_next, wr_ptr_next}),
      .q_o       (state_q),
      .mismatch_o(state_mismatch)
  );

  // Encode on the way in
  wire [CODE_W-1:0] push_code;

  tk_secded_enc #(
      .DATA_W(WIDTH)
  ) u_enc (
      .data_i(push_data_i),
      .code_o(push_code)
  );

  // Walk the slots, one per cycle. The triplet holds the walk pointer and, for the
  // slot read in the last cycle, its index, whether it held an entry and whether
  // that cycle pushed.
  wire [WALK_W-1:0] walk_q;
  wire [PTR_W-1:0] walk_ptr = walk_q[0+:PTR_W];
  wire [PTR_W-1:0] check_slot = walk_q[PTR_W+:PTR_W];
  wire check_held = walk_q[2*PTR_W];
  wire check_pushed = walk_q[2*PTR_W+1];
  wire walk_mismatch;

  wire [PTR_W-1:0] walk_offset = walk_ptr - rd_ptr;
  wire walk_held = {1'b0, walk_offset} < level;

  tk_tmr_reg #(
      .WIDTH(WALK_W)
  ) u_walk (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({do_push, walk_held, walk_ptr, walk_ptr + 1'b1}),
      .q_o       (walk_q),
      .mismatch_o(walk_mismatch)
  );

  // Write storage, which is not reset
  reg [CODE_W-1:0] mem[0:DEPTH-1];

  // Hold the walked slot still coded, so an upset here is corrected too
  reg [CODE_W-1:0] check_code_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      check_code_reg <= {CODE_W{1'b0}};
    end else begin
      check_code_reg <= mem[walk_ptr];
    end
  end

  // Correct the walked slot and encode it again from the coded register, never
  // from a plain copy, so one upset cannot write back a wrong entry under a
  // valid code
  wire [WIDTH-1:0] check_data;
  wire check_single;
  wire check_double;
  wire [CODE_W-1:0] scrub_code;

  tk_secded_dec #(
      .DATA_W(WIDTH)
  ) u_check_dec (
      .code_i      (check_code_reg),
      .data_o      (check_data),
      .single_err_o(check_single),
      .double_err_o(check_double)
  );

  tk_secded_enc #(
      .DATA_W(WIDTH)
  ) u_scrub_enc (
      .data_i(check_data),
      .code_o(scrub_code)
  );

  // A push in the read or write-back cycle takes the write port, and the slot waits for its
  // next visit
  wire scrub_write = check_held && check_single && !check_pushed && !do_push;
  wire unused_double = check_double;

  always @(posedge clk) begin
    if (do_push) begin
      mem[wr_ptr] <= push_code;
    end else if (scrub_write) begin
      mem[check_slot] <= scrub_code;
    end
  end

  // Register the next head word, still coded, so the pointer vote and the entry
  // select stay off the register read path. The pop is decoded late from the APB
  // address, so both heads are read ahead with the push that each case allows,
  // and the pop only selects between them.
  wire [ PTR_W-1:0] rd_ptr_plus = rd_ptr + 1'b1;
  wire              push_stay = push_i & ~full_o;
  wire [CODE_W-1:0] head_stay = (push_stay && wr_ptr == rd_ptr) ? push_code : mem[rd_ptr];
  wire [CODE_W-1:0] head_step = (push_i && wr_ptr == rd_ptr_plus) ? push_code : mem[rd_ptr_plus];
  reg  [CODE_W-1:0] head_code_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      head_code_reg <= {CODE_W{1'b0}};
    end else begin
      head_code_reg <= do_pop ? head_step : head_stay;
    end
  end

  // Decode the head
  wire head_single;
  wire head_double;

  wire [WIDTH-1:0] head_corrected;

  tk_secded_dec #(
      .DATA_W(WIDTH)
  ) u_dec (
      .code_i      (head_code_reg),
      .data_o      (head_corrected),
      .single_err_o(head_single),
      .double_err_o(head_double)
  );

  // Show an uncorrectable entry as stored, because a double error can name a wrong bit
  assign pop_data_o = head_double ? head_code_reg[WIDTH-1:0] : head_corrected;
  assign pop_corrected_o = !empty_o && head_single;
  assign pop_uncorr_o = !empty_o && head_double;
  assign level_o = level;
  assign scrub_corrected_o = scrub_write;
  assign mismatch_o = state_mismatch || walk_mismatch;

endmodule
