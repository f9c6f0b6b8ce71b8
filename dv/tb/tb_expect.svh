// Expected results of a case

localparam EXP_MAX = 65536;
localparam MSG_MAX = 16384;
localparam REG_MAX = 8192;

integer acc_exp[0:EXP_MAX-1];
reg acc_rel[0:EXP_MAX-1];
integer acc_count;
integer acc_ptr;
reg [31:0] msg_exp[0:8*MSG_MAX-1];
integer msg_exp_count;
integer msg_any;
reg [15:0] reg_addr[0:REG_MAX-1];
reg [31:0] reg_value[0:REG_MAX-1];
reg [31:0] reg_mask[0:REG_MAX-1];
integer reg_count;
reg [15:0] delta_addr[0:REG_MAX-1];
reg [31:0] delta_value[0:REG_MAX-1];
reg [31:0] delta_start[0:REG_MAX-1];
integer delta_count;
integer dead_start[0:EXP_MAX-1];
integer dead_end[0:EXP_MAX-1];
reg dead_rel[0:EXP_MAX-1];
integer dead_count;
integer dead_total_start;
integer dead_total_end;
integer dead_total_count;
reg dead_total_seen;
integer score_cycle[0:EXP_MAX-1];
reg score_hit[0:EXP_MAX-1];
integer score_count;
integer score_ptr;
integer score_min;

// Return the first character of a right-aligned token
function [7:0] first_char(input [8*64-1:0] token);
  integer i;
  reg found;
  begin
    first_char = 8'h00;
    found = 1'b0;
    for (i = 63; i >= 0; i = i - 1) begin
      if (!found && token[8*i+:8] != 8'h00) begin
        first_char = token[8*i+:8];
        found = 1'b1;
      end
    end
  end
endfunction

task load_expect(input [8*512-1:0] path);
  integer fd;
  integer n;
  integer items;
  integer a;
  integer b;
  integer c;
  reg [8*64-1:0] word;
  reg [31:0] m[0:7];
  reg [31:0] h0;
  reg [31:0] h1;
  reg [31:0] h2;
  integer line_number;
  begin
    acc_count = 0;
    msg_exp_count = 0;
    msg_any = -1;
    reg_count = 0;
    delta_count = 0;
    dead_count = 0;
    dead_total_seen = 1'b0;
    score_count = 0;
    score_min = -1;
    invariant_only = force_invariant;
    line_number = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_fail($sformatf("cannot open %0s", path));
    end
    while (!$feof(fd)) begin
      line = 0;
      n = $fgets(line, fd);
      line_number = line_number + 1;
      word = 0;
      items = $sscanf(line, "%s", word);
      if (n == 0 || items < 1 || first_char(word) == "#") begin
        // skip blank and comment lines
      end else if (word == "accept" || word == "accept_rel_commit") begin
        items = $sscanf(line, "%s %d", word, a);
        if (items != 2) tb_fail($sformatf("expected file line %0d: bad %0s line", line_number, word));
        acc_exp[acc_count] = a;
        acc_rel[acc_count] = (word != "accept");
        acc_count = acc_count + 1;
      end else if (word == "msg") begin
        items = $sscanf(line, "%s %h %h %h %h %h %h %h %h", word, m[0], m[1], m[2], m[3], m[4],
                        m[5], m[6], m[7]);
        if (items != 9) begin
          tb_fail($sformatf("expected file line %0d: bad msg line", line_number));
        end
        for (a = 0; a < 8; a = a + 1) begin
          msg_exp[8*msg_exp_count+a] = m[a];
        end
        msg_exp_count = msg_exp_count + 1;
      end else if (word == "msg_any") begin
        items = $sscanf(line, "%s %d", word, a);
        if (items != 2) tb_fail($sformatf("expected file line %0d: bad %0s line", line_number, word));
        msg_any = a;
      end else if (word == "reg") begin
        items = $sscanf(line, "%s %h %h %h", word, h0, h1, h2);
        if (items != 4) tb_fail($sformatf("expected file line %0d: bad %0s line", line_number, word));
        reg_addr[reg_count] = h0[15:0];
        reg_value[reg_count] = h1;
        reg_mask[reg_count] = h2;
        reg_count = reg_count + 1;
      end else if (word == "delta") begin
        items = $sscanf(line, "%s %h %h", word, h0, h1);
        if (items != 3) tb_fail($sformatf("expected file line %0d: bad %0s line", line_number, word));
        delta_addr[delta_count] = h0[15:0];
        delta_value[delta_count] = h1;
        delta_count = delta_count + 1;
      end else if (word == "dead" || word == "dead_rel_commit") begin
        items = $sscanf(line, "%s %d %d", word, a, b);
        if (items != 3) tb_fail($sformatf("expected file line %0d: bad %0s line", line_number, word));
        dead_start[dead_count] = a;
        dead_end[dead_count] = b;
        dead_rel[dead_count] = (word != "dead");
        dead_count = dead_count + 1;
      end else if (word == "dead_cycles") begin
        items = $sscanf(line, "%s %d %d %d", word, a, b, c);
        if (items != 4) tb_fail($sformatf("expected file line %0d: bad %0s line", line_number, word));
        dead_total_seen = 1'b1;
        dead_total_start = a;
        dead_total_end = b;
        dead_total_count = c;
      end else if (word == "invariant_only") begin
        invariant_only = 1'b1;
      end else if (word == "score_accept") begin
        items = $sscanf(line, "%s %d", word, a);
        if (items != 2) tb_fail($sformatf("expected file line %0d: bad %0s line", line_number, word));
        score_cycle[score_count] = a;
        score_hit[score_count] = 1'b0;
        score_count = score_count + 1;
      end else if (word == "score_min") begin
        items = $sscanf(line, "%s %d", word, a);
        if (items != 2) tb_fail($sformatf("expected file line %0d: bad %0s line", line_number, word));
        score_min = a;
      end else if (wd_expect_word(word)) begin
        wd_expect_line(line_number);
      end else begin
        tb_fail($sformatf("expected file line %0d: unknown line %0s", line_number, word));
      end
      if (acc_count >= EXP_MAX || msg_exp_count >= MSG_MAX || reg_count >= REG_MAX ||
          delta_count >= REG_MAX || dead_count >= EXP_MAX || score_count >= EXP_MAX) begin
        tb_fail("expected file too large for the testbench tables");
      end
    end
    $fclose(fd);
    if (score_count > 0 && score_min < 0) begin
      tb_fail("score_accept lines without score_min");
    end
    $display("expected: %0d accepts, %0d messages, %0d registers, %0d dead runs%0s", acc_count,
             msg_exp_count, reg_count, dead_count, invariant_only ? ", invariants only" : "");
  end
endtask

// Move cycles given relative to the commit time, then sort the accept list
task resolve_relative(input [31:0] commit_time);
  integer i;
  integer j;
  integer key;
  reg any;
  begin
    any = 1'b0;
    for (i = 0; i < acc_count; i = i + 1) begin
      if (acc_rel[i]) begin
        acc_exp[i] = acc_exp[i] + commit_time;
        acc_rel[i] = 1'b0;
        any = 1'b1;
      end
    end
    for (i = 0; i < dead_count; i = i + 1) begin
      if (dead_rel[i]) begin
        dead_start[i] = dead_start[i] + commit_time;
        dead_end[i] = dead_end[i] + commit_time;
        dead_rel[i] = 1'b0;
      end
    end
    if (any) begin
      for (i = 1; i < acc_count; i = i + 1) begin
        key = acc_exp[i];
        j = i - 1;
        while (j >= 0 && acc_exp[j] > key) begin
          acc_exp[j+1] = acc_exp[j];
          j = j - 1;
        end
        acc_exp[j+1] = key;
      end
    end
  end
endtask

// Count the model's dead cycles in [from, to)
function integer dead_between(input integer from, input integer to);
  integer i;
  integer lo;
  integer hi;
  integer sum;
  begin
    sum = 0;
    for (i = 0; i < dead_count; i = i + 1) begin
      lo = dead_start[i] > from ? dead_start[i] : from;
      hi = dead_end[i] < to ? dead_end[i] : to;
      if (hi > lo) begin
        sum = sum + (hi - lo);
      end
    end
    dead_between = sum;
  end
endfunction
