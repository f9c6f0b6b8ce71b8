// Expected results of a case

localparam EXP_MAX = 65536;
localparam MSG_MAX = 16384;
localparam REG_MAX = 8192;

integer acc_exp[0:EXP_MAX-1];
integer acc_count;
integer acc_ptr;
integer rel_acc_commit[0:EXP_MAX-1];
integer rel_acc_offset[0:EXP_MAX-1];
integer rel_acc_count;
reg [31:0] msg_exp[0:8*MSG_MAX-1];
integer msg_rel[0:MSG_MAX-1];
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
integer dead_rel[0:EXP_MAX-1];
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
    rel_acc_count = 0;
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
      end else if (word == "accept") begin
        items = $sscanf(line, "%s %d", word, a);
        if (items != 2) tb_fail($sformatf("expected file line %0d: bad %0s line", line_number, word));
        acc_exp[acc_count] = a;
        acc_count = acc_count + 1;
      end else if (word == "accept_rel_commit") begin
        items = $sscanf(line, "%s %d %d", word, c, a);
        if (items != 3 || c < 0) begin
          tb_fail($sformatf("expected file line %0d: bad %0s line", line_number, word));
        end
        rel_acc_commit[rel_acc_count] = c;
        rel_acc_offset[rel_acc_count] = a;
        rel_acc_count = rel_acc_count + 1;
      end else if (word == "msg") begin
        items = $sscanf(line, "%s %h %h %h %h %h %h %h %h", word, m[0], m[1], m[2], m[3], m[4],
                        m[5], m[6], m[7]);
        if (items != 9) begin
          tb_fail($sformatf("expected file line %0d: bad msg line", line_number));
        end
        for (a = 0; a < 8; a = a + 1) begin
          msg_exp[8*msg_exp_count+a] = m[a];
        end
        msg_rel[msg_exp_count] = -1;
        msg_exp_count = msg_exp_count + 1;
      end else if (word == "msg_rel_commit") begin
        items = $sscanf(line, "%s %d %h %h %h %h %h %h %h %h", word, c, m[0], m[1], m[2], m[3],
                        m[4], m[5], m[6], m[7]);
        if (items != 10 || c < 0) begin
          tb_fail($sformatf("expected file line %0d: bad msg_rel_commit line", line_number));
        end
        for (a = 0; a < 8; a = a + 1) begin
          msg_exp[8*msg_exp_count+a] = m[a];
        end
        msg_rel[msg_exp_count] = c;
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
      end else if (word == "dead") begin
        items = $sscanf(line, "%s %d %d", word, a, b);
        if (items != 3) tb_fail($sformatf("expected file line %0d: bad %0s line", line_number, word));
        dead_start[dead_count] = a;
        dead_end[dead_count] = b;
        dead_rel[dead_count] = -1;
        dead_count = dead_count + 1;
      end else if (word == "dead_rel_commit") begin
        items = $sscanf(line, "%s %d %d %d", word, c, a, b);
        if (items != 4 || c < 0) begin
          tb_fail($sformatf("expected file line %0d: bad %0s line", line_number, word));
        end
        dead_start[dead_count] = a;
        dead_end[dead_count] = b;
        dead_rel[dead_count] = c;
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
      if (acc_count + rel_acc_count >= EXP_MAX || msg_exp_count >= MSG_MAX ||
          reg_count >= REG_MAX ||
          delta_count >= REG_MAX || dead_count >= EXP_MAX || score_count >= EXP_MAX) begin
        tb_fail("expected file too large for the testbench tables");
      end
    end
    $fclose(fd);
    if (score_count > 0 && score_min < 0) begin
      tb_fail("score_accept lines without score_min");
    end
    $display("expected: %0d accepts, %0d messages, %0d registers, %0d dead runs%0s",
             acc_count + rel_acc_count, msg_exp_count, reg_count, dead_count,
             invariant_only ? ", invariants only" : "");
  end
endtask

// Move the lines of commit index to cycles after its COMMIT_TIME. Index 0 is the
// last setup commit, index k the k-th COMMIT_TIME read of the timed phase.
task resolve_relative(input integer index, input [31:0] base, input integer now);
  integer i;
  integer j;
  integer value;
  integer moved;
  reg [47:0] tag;
  reg [31:0] crc;
  begin
    moved = 0;

    // Insert accepts into the part of the list not yet seen
    for (i = 0; i < rel_acc_count; i = i + 1) begin
      if (rel_acc_commit[i] == index) begin
        value = rel_acc_offset[i] + base;
        if (value <= now) begin
          tb_fail($sformatf("accept at COMMIT_TIME + %0d (cycle %0d) is not after the read at %0d",
                            rel_acc_offset[i], value, now));
        end
        j = acc_count - 1;
        while (j >= acc_ptr && acc_exp[j] > value) begin
          acc_exp[j+1] = acc_exp[j];
          j = j - 1;
        end
        acc_exp[j+1] = value;
        acc_count = acc_count + 1;
        rel_acc_commit[i] = -1;
        moved = moved + 1;
      end
    end

    // Shift message time tags and recompute their CRC
    for (i = 0; i < msg_exp_count; i = i + 1) begin
      if (msg_rel[i] == index) begin
        tag = {msg_exp[8*i+2][15:0], msg_exp[8*i+3]} + {16'h0, base};
        msg_exp[8*i+2] = {16'h0, tag[47:32]};
        msg_exp[8*i+3] = tag[31:0];
        crc = 32'hFFFFFFFF;
        for (j = 0; j < 7; j = j + 1) crc = crc32_word(crc, msg_exp[8*i+j]);
        msg_exp[8*i+7] = crc ^ 32'hFFFFFFFF;
        msg_rel[i] = -1;
        moved = moved + 1;
      end
    end

    // Shift dead runs
    for (i = 0; i < dead_count; i = i + 1) begin
      if (dead_rel[i] == index) begin
        dead_start[i] = dead_start[i] + base;
        dead_end[i] = dead_end[i] + base;
        dead_rel[i] = -1;
        moved = moved + 1;
      end
    end
    if (moved > 0) begin
      $display("[%0d] commit %0d: COMMIT_TIME %0d, %0d relative lines placed", now, index, base,
               moved);
    end
  end
endtask

// Fail on relative lines whose commit time was never read
task check_resolved;
  integer i;
  begin
    for (i = 0; i < rel_acc_count; i = i + 1) begin
      if (rel_acc_commit[i] >= 0) begin
        tb_fail($sformatf("accept relative to commit %0d never placed", rel_acc_commit[i]));
      end
    end
    for (i = 0; i < msg_exp_count; i = i + 1) begin
      if (msg_rel[i] >= 0) begin
        tb_fail($sformatf("message %0d relative to commit %0d never placed", i, msg_rel[i]));
      end
    end
    for (i = 0; i < dead_count; i = i + 1) begin
      if (dead_rel[i] >= 0) begin
        tb_fail($sformatf("dead run relative to commit %0d never placed", dead_rel[i]));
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
