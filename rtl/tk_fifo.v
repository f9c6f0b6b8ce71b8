// Flop FIFO with first-word fall-through

module tk_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter TMR_PTRS = 0
) (
    input clk,
    input rst_n,
    input push_i,
    input [WIDTH-1:0] push_data_i,
    output full_o,
    input pop_i,
    output [WIDTH-1:0] pop_data_o,
    output empty_o,
    output [$clog2(DEPTH+1)-1:0] level_o,
    output mismatch_o
);

  localparam PTR_W = $clog2(DEPTH);
  localparam LEVEL_W = $clog2(DEPTH + 1);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  wire [PTR_W-1:0] wr_ptr;
  wire [PTR_W-1:0] rd_ptr;
  wire [LEVEL_W-1:0] level;
  wire [PTR_W-1:0] wr_ptr_next;
  wire [PTR_W-1:0] rd_ptr_next;
  reg [LEVEL_W-1:0] level_next;
  wire do_push;
  wire do_pop;

  generate
    if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
      $error("tk_fifo needs a power-of-two DEPTH of at least 2");
    end
  endgenerate

  // Accept a push when full only beside a pop
  assign empty_o = level == {LEVEL_W{1'b0}};
  assign full_o = level[LEVEL_W-1];
  assign do_pop = pop_i & ~empty_o;
  assign do_push = push_i & (~full_o | do_pop);

  // Step the pointers and the level
  assign wr_ptr_next = wr_ptr + 1'b1;
  assign rd_ptr_next = rd_ptr + 1'b1;

  always @(*) begin
    level_next = level;
    if (do_push && !do_pop) begin
      level_next = level + 1'b1;
    end else if (do_pop && !do_push) begin
      level_next = level - 1'b1;
    end
  end

  // Hold pointers and level in plain or triplicated registers
  generate
    if (TMR_PTRS != 0) begin : g_tmr
      wire [2:0] mismatch;

      tk_tmr_reg #(
          .WIDTH(PTR_W)
      ) u_wr_ptr (
          .clk       (clk),
          .rst_n     (rst_n),
          .load_i    (do_push),
          .d_i       (wr_ptr_next),
          .q_o       (wr_ptr),
          .mismatch_o(mismatch[0])
      );

      tk_tmr_reg #(
          .WIDTH(PTR_W)
      ) u_rd_ptr (
          .clk       (clk),
          .rst_n     (rst_n),
          .load_i    (do_pop),
          .d_i       (rd_ptr_next),
          .q_o       (rd_ptr),
          .mismatch_o(mismatch[1])
      );

      tk_tmr_reg #(
          .WIDTH(LEVEL_W)
      ) u_level (
          .clk       (clk),
          .rst_n     (rst_n),
          .load_i    (do_push ^ do_pop),
          .d_i       (level_next),
          .q_o       (level),
          .mismatch_o(mismatch[2])
      );

      assign mismatch_o = |mismatch;
    end else begin : g_plain
      reg [  PTR_W-1:0] wr_ptr_reg;
      reg [  PTR_W-1:0] rd_ptr_reg;
      reg [LEVEL_W-1:0] level_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          wr_ptr_reg <= {PTR_W{1'b0}};
          rd_ptr_reg <= {PTR_W{1'b0}};
          level_reg  <= {LEVEL_W{1'b0}};
        end else begin
          if (do_push) begin
            wr_ptr_reg <= wr_ptr_next;
          end
          if (do_pop) begin
            rd_ptr_reg <= rd_ptr_next;
          end
          level_reg <= level_next;
        end
      end

      assign wr_ptr = wr_ptr_reg;
      assign rd_ptr = rd_ptr_reg;
      assign level  = level_reg;
      assign mismatch_o = 1'b0;
    end
  endgenerate

  // Write storage, which is not reset
  always @(posedge clk) begin
    if (do_push) begin
      mem[wr_ptr] <= push_data_i;
    end
  end

  assign pop_data_o = mem[rd_ptr];
  assign level_o = level;

endmodule
