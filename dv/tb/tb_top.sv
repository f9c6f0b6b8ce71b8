// Tiaki-TRG top-level testbench

`timescale 1ns / 1ps
`include "tk_defs.vh"

module tb;

  localparam N_TILES = `TK_N_TILES;
  localparam N_TOWERS = `TK_N_TOWERS;
  localparam N_RO = 2 * N_TILES;
  localparam N_UNITS = `TK_N_UNITS;
  localparam END_WATCHDOG = 100000;

  // Delay of the testbench writes into the design after the rising edge, in ns
  localparam WRITE_DELAY = 2;

  // Ports
  reg clk;
  reg rst_n;
  reg [N_RO-1:0] readout_i;
  reg [8*N_TOWERS-1:0] link_data_i;
  reg pps_i;
  reg [31:0] mission_time_i;
  reg mission_time_valid_i;
  reg busy_i;
  reg s_apb_psel;
  reg s_apb_penable;
  reg s_apb_pwrite;
  reg [15:0] s_apb_paddr;
  reg [31:0] s_apb_pwdata;
  reg [3:0] s_apb_pstrb;
  reg [2:0] s_apb_pprot;
  wire [31:0] s_apb_prdata;
  wire s_apb_pready;
  wire s_apb_pslverr;
  wire trigger_accept_o;
  wire m_axis_tvalid;
  reg m_axis_tready;
  wire [31:0] m_axis_tdata;
  wire m_axis_tlast;
  wire fault_irq_o;

  tk_top dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .readout_i           (readout_i),
      .link_data_i         (link_data_i),
      .pps_i               (pps_i),
      .mission_time_i      (mission_time_i),
      .mission_time_valid_i(mission_time_valid_i),
      .busy_i              (busy_i),
      .s_apb_psel          (s_apb_psel),
      .s_apb_penable       (s_apb_penable),
      .s_apb_pwrite        (s_apb_pwrite),
      .s_apb_paddr         (s_apb_paddr),
      .s_apb_pwdata        (s_apb_pwdata),
      .s_apb_pstrb         (s_apb_pstrb),
      .s_apb_pprot         (s_apb_pprot),
      .s_apb_prdata        (s_apb_prdata),
      .s_apb_pready        (s_apb_pready),
      .s_apb_pslverr       (s_apb_pslverr),
      .trigger_accept_o    (trigger_accept_o),
      .m_axis_tvalid       (m_axis_tvalid),
      .m_axis_tready       (m_axis_tready),
      .m_axis_tdata        (m_axis_tdata),
      .m_axis_tlast        (m_axis_tlast),
      .fault_irq_o         (fault_irq_o)
  );

`ifdef TB_SYSTF
  `define TB_MEM_CLEAR $tb_mem_clear
  `define TB_UPSET_SEED $tb_upset_seed
  `define TB_UPSET_FLIP $tb_upset_flip
  `define TB_WALL $tb_wall_seconds
  `define TB_CFG_FORCE $tb_cfg_force
  `define TB_UPSET_MATCH $tb_upset_match
  `define TB_UPSET_NAMED $tb_upset_named
  `define TB_UPSET_LAST_MATCHES $tb_upset_last_matches
  `define TB_SIGNAL_HIGH $tb_signal_high
`else
  import "DPI-C" function int tb_mem_clear();
  import "DPI-C" function void tb_upset_seed(input int seed, input int used_words);
  import "DPI-C" function int tb_upset_flip(input int kind);
  import "DPI-C" function real tb_wall_seconds();
  import "DPI-C" function int tb_cfg_force(input int index, input int value);
  import "DPI-C" function int tb_upset_match(input string pattern, input int seed);
  import "DPI-C" function int tb_upset_named(input string pattern);
  import "DPI-C" function int tb_upset_last_matches(input string glob);
  import "DPI-C" function int tb_signal_high(input string name);
  `define TB_MEM_CLEAR tb_mem_clear
  `define TB_UPSET_SEED tb_upset_seed
  `define TB_UPSET_FLIP tb_upset_flip
  `define TB_WALL tb_wall_seconds
  `define TB_CFG_FORCE tb_cfg_force
  `define TB_UPSET_MATCH tb_upset_match
  `define TB_UPSET_NAMED tb_upset_named
  `define TB_UPSET_LAST_MATCHES tb_upset_last_matches
  `define TB_SIGNAL_HIGH tb_signal_high
`endif

  // Run state
  reg [8*64-1:0] test_name;
  reg [8*512-1:0] stim_path;
  reg [8*512-1:0] exp_path;
  reg [8*1024-1:0] line;
  reg [8*1024-1:0] timed_line;
  reg invariant_only;
  reg force_invariant;
  reg allow_cut;
  reg pass_abort;
  reg failed;
  integer cyc;
  integer high_edges;
  integer low_edges;
  reg running;
  reg reset_settled;
  integer total_edges;
  integer watchdog_limit;
  real wall_start;
  real wall_end;
  integer i_macros;
  reg quiesce;

  // Timed phase
  integer stim_fd;
  reg timed_go;
  reg timed_have;
  reg timed_is_end;
  integer timed_cycle;
  integer end_cycle;
  reg end_reached;
  integer origin_cycle;
  integer stim_line_number;
  reg [31:0] commit_time;
  reg commit_time_known;
  integer commit_read_ticket[0:15];
  integer commit_read_head;
  integer commit_read_tail;
  localparam SNAP_MAX = 2048;
  integer snap_ticket[0:SNAP_MAX-1];
  reg [31:0] snap_elapsed_timed[0:SNAP_MAX-1];
  reg [31:0] snap_dead_timed[0:SNAP_MAX-1];
  integer snap_count;
  integer snap_done;
  integer tready_policy;
  integer tready_permille;
  reg [63:0] tready_state;
  reg mtime_strobe;
  integer accepts_seen;
  integer accepts_after_origin;
  integer timed_late;

  // Upsets
  reg upset_on;
  integer upset_kind;
  integer upset_every;
  integer upset_next;
  reg upset_due;
  integer upset_done;
  integer upset_used_words;
  integer plus_upset_every;
  integer plus_upset_kind;
  integer plus_upset_seed;
  string named_pattern;
  string named_once;
  reg named_on;
  reg named_once_due;
  reg when_armed;
  string when_signal;
  string when_pattern;
  integer when_seed;
  integer when_limit;
  integer named_every;
  integer named_next;
  integer named_copies;
  integer named_words;
  integer apb_bound;
  localparam MISMATCH_SLOTS = 16;
  integer mismatch_slots;
  integer mismatch_ticket[0:MISMATCH_SLOTS-1];
  integer mismatch_state[0:MISMATCH_SLOTS-1];
  reg [15:0] mismatch_addr[0:MISMATCH_SLOTS-1];
  integer mismatch_lsb[0:MISMATCH_SLOTS-1];
  integer mismatch_width[0:MISMATCH_SLOTS-1];
  integer mismatch_copies[0:MISMATCH_SLOTS-1];
  reg [31:0] mismatch_start[0:MISMATCH_SLOTS-1];
  string mismatch_glob[0:MISMATCH_SLOTS-1];
  event deposit_wake;
  reg force_due;
  integer force_hold;
  integer force_word;
  reg [31:0] force_value;

  // Snapshots
  reg [47:0] snap_elapsed[0:1];
  reg [47:0] snap_live[0:1];
  reg [47:0] snap_dead[0:1];
  integer snap_write_start[0:1];
  integer snap_write_end[0:1];

  // Global reset checks
  localparam INIT_CYCLES = 455;
  integer global_reset_at;
  reg global_reset_drop;
  integer pass_number;

  // Readout levels, driven once per cycle. Verilator keeps one pending value per
  // nonblocking bit assignment, so two readouts set in one cycle would lose one.
  reg [N_RO-1:0] ro_level;

  // Hot and stuck readouts
  integer ro_first_high[0:N_RO-1];
  integer ro_last_level[0:N_RO-1];
  integer mask_rise[0:N_RO-1];
  reg [N_RO-1:0] mask_prev;

  task tb_fail(input string reason);
    begin
      if (!failed) begin
        failed = 1'b1;
        $display("[%0d] error: %0s", cyc, reason);
        $display("FAIL %0s: %0s", test_name, reason);
        $fatal(1, "test failed");
      end
    end
  endtask

`include "tb_crc.svh"
`include "tb_apb.svh"
`include "tb_link.svh"
`include "tb_expect.svh"
`include "tb_axis.svh"
`include "tb_local.svh"
`include "tb_wd.svh"

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Draw the next TREADY level from the testbench generator
  function tready_draw(input integer permille);
    begin
      tready_state = tready_state * 64'd6364136223846793005 + 64'd1442695040888963407;
      tready_draw = (tready_state[62:31] % 1000) < permille;
    end
  endfunction

  // Read the next timed line of the stimulus, skipping comments
  task read_timed_line;
    integer n;
    integer items;
    reg [8*64-1:0] word;
    begin
      timed_have = 1'b0;
      while (!timed_have && !$feof(stim_fd)) begin
        timed_line = 0;
        n = $fgets(timed_line, stim_fd);
        stim_line_number = stim_line_number + 1;
        word = 0;
        items = $sscanf(timed_line, "%s %d", word, timed_cycle);
        if (n == 0 || items < 1 || first_char(word) == "#") begin
          // skip
        end else if (word == "at" && items == 2) begin
          timed_have = 1'b1;
          timed_is_end = 1'b0;
        end else if (word == "end" && items == 2) begin
          timed_have = 1'b1;
          timed_is_end = 1'b1;
        end else begin
          tb_fail($sformatf("stimulus line %0d: not a timed command: %0s", stim_line_number, word));
        end
      end
      if (!timed_have) begin
        tb_fail("stimulus ends without an end line");
      end
    end
  endtask

  // Apply one timed command in its cycle
  task apply_timed(input integer now);
    integer items;
    integer c;
    integer a;
    integer b;
    integer ticket;
    reg [8*64-1:0] word;
    reg [8*64-1:0] kind;
    reg [8*64-1:0] extra;
    reg [31:0] h[0:5];
    reg [1:0] error;
    begin
      kind = 0;
      extra = 0;
      items = $sscanf(timed_line, "%s %d %s", word, c, kind);
      if (kind == "ro") begin
        items = $sscanf(timed_line, "%s %d %s %d %d", word, c, kind, a, b);
        if (items != 5 || a < 0 || a >= N_RO) begin
          tb_fail($sformatf("stimulus line %0d: bad ro command", stim_line_number));
        end
        ro_level[a] = (b != 0);
        if (b != 0 && ro_first_high[a] < 0) begin
          ro_first_high[a] = now;
        end
        ro_last_level[a] = b;
      end else if (kind == "frame") begin
        // Scan the optional error on its own, because Verilator returns -1 when the
        // line ends before the format does
        items = $sscanf(timed_line, "%s %d %s %d %h %h %h %h %h", word, c, kind, a, h[0], h[1],
                        h[2], h[3], h[4]);
        error = LINK_ERR_NONE;
        if (items != 9) begin
          tb_fail($sformatf("stimulus line %0d: bad frame command", stim_line_number));
        end
        items = $sscanf(timed_line, "%s %d %s %d %h %h %h %h %h %s", word, c, kind, a, h[0], h[1],
                        h[2], h[3], h[4], extra);
        if (items == 10 && extra != 0) begin
          if (extra == "crc_err") error = LINK_ERR_CRC;
          else if (extra == "sync_err") error = LINK_ERR_SYNC;
          else if (extra == "seq_err") error = LINK_ERR_SEQ;
          else tb_fail($sformatf("stimulus line %0d: unknown frame error", stim_line_number));
        end
        link_override(now, a, h[0][7:0], h[1][7:0], h[2][7:0], h[3][7:0], h[4][7:0], error);
      end else if (kind == "link") begin
        items = $sscanf(timed_line, "%s %d %s %d %s", word, c, kind, a, extra);
        if (items != 5 || a < 0 || a >= N_TOWERS || (extra != "off" && extra != "on")) begin
          tb_fail($sformatf("stimulus line %0d: bad link command", stim_line_number));
        end
        link_off[a] = (extra == "off");
      end else if (kind == "busy") begin
        items = $sscanf(timed_line, "%s %d %s %d", word, c, kind, a);
        busy_i <= (a != 0);
      end else if (kind == "pps") begin
        items = $sscanf(timed_line, "%s %d %s %d", word, c, kind, a);
        pps_i <= (a != 0);
      end else if (kind == "mtime") begin
        items = $sscanf(timed_line, "%s %d %s %d", word, c, kind, a);
        mission_time_i <= a;
        mission_time_valid_i <= 1'b1;
        mtime_strobe = 1'b1;
      end else if (kind == "tready") begin
        items = $sscanf(timed_line, "%s %d %s %s %d %d", word, c, kind, extra, a, b);
        if (extra == "ready") tready_policy = 0;
        else if (extra == "stall") tready_policy = 1;
        else if (extra == "random" && items == 6) begin
          tready_policy = 2;
          tready_permille = a;
          tready_state = b;
        end else tb_fail($sformatf("stimulus line %0d: bad tready command", stim_line_number));
      end else if (kind == "wr") begin
        // An optional last field gives the cycle in which PREADY must be high
        items = $sscanf(timed_line, "%s %d %s %h %h %d", word, c, kind, h[0], h[1], a);
        apb_next_ready = items == 6 ? a : -1;
        ticket = apb_push(1'b1, h[0][15:0], h[1], 32'h0, APB_W_OK, now);
      end else if (kind == "rd") begin
        items = $sscanf(timed_line, "%s %d %s %h %h %h %d", word, c, kind, h[0], h[1], h[2], a);
        apb_next_ready = items == 7 ? a : -1;
        ticket = apb_push(1'b0, h[0][15:0], h[1], h[2], APB_R_CHECK, now);
      end else if (kind == "rd_switch") begin
        items = $sscanf(timed_line, "%s %d %s %h %h %d %h %h", word, c, kind, h[0], h[1], a, h[2], h[3]);
        if (items != 8) tb_fail($sformatf("stimulus line %0d: bad rd_switch command", stim_line_number));
        ticket = apb_push(1'b0, h[0][15:0], h[2], h[1], APB_R_SWITCH, now);
        apb_q_switch[ticket%APB_Q] = a;
        apb_q_new[ticket%APB_Q] = h[3];
      end else if (kind == "force_cfg") begin
        items = $sscanf(timed_line, "%s %d %s %d %h", word, c, kind, a, h[0]);
        if (items != 5 || a < 0) begin
          tb_fail($sformatf("stimulus line %0d: bad force_cfg command", stim_line_number));
        end
        force_due = 1'b1;
        force_word = a;
        force_value = h[0];
      end else if (kind == "snap") begin
        if (snap_count >= SNAP_MAX) tb_fail("too many timed snapshots");
        ticket = apb_push(1'b1, `TK_REG_CNT_SNAP, 32'h1, 32'h0, APB_W_OK, now);
        snap_ticket[snap_count] = apb_push(1'b0, `TK_REG_ELAPSED_LO, 32'h0, 32'h0, APB_RAW, now);
        ticket = apb_push(1'b0, `TK_REG_DEAD_LO, 32'h0, 32'h0, APB_RAW, now);
        snap_count = snap_count + 1;
      end else if (kind == "commit_time") begin
        if (commit_read_tail - commit_read_head >= 16) begin
          tb_fail($sformatf("stimulus line %0d: too many COMMIT_TIME reads pending",
                            stim_line_number));
        end
        ticket = apb_push(1'b0, `TK_REG_COMMIT_TIME, 32'h0, 32'h0, APB_RAW, now);
        commit_read_ticket[commit_read_tail%16] = ticket;
        commit_read_tail = commit_read_tail + 1;
      end else if (kind == "upset") begin
        items = $sscanf(timed_line, "%s %d %s %s %d %d", word, c, kind, extra, a, b);
        if (extra == "off") begin
          upset_on = 1'b0;
        end else begin
          if (extra == "tmr") upset_kind = 0;
          else if (extra == "ram") upset_kind = 1;
          else if (extra == "cfg") upset_kind = 2;
          else if (extra == "all") upset_kind = 3;
          else if (extra == "ctl") upset_kind = 4;
          else tb_fail($sformatf("stimulus line %0d: bad upset kind", stim_line_number));
          if (items != 6 || a <= 0) begin
            tb_fail($sformatf("stimulus line %0d: bad upset command", stim_line_number));
          end
          `TB_UPSET_SEED(b, upset_used_words);
          upset_on = 1'b1;
          upset_every = a;
          upset_next = now;
          $display("[%0d] upsets of kind %0s every %0d cycles", now, extra, a);
        end
      end else if (kind == "upset_named" || kind == "upset_at") begin
        upset_named_command(now);
      end else if (kind == "upset_when") begin
        upset_when_command(now);
      end else if (kind == "apb_bound") begin
        items = $sscanf(timed_line, "%s %d %s %d", word, c, kind, a);
        if (items != 4 || a < 0) tb_fail($sformatf("stimulus line %0d: bad apb_bound", stim_line_number));
        apb_bound = a;
      end else if (kind == "mismatch_mark" || kind == "mismatch_check") begin
        mismatch_command(now);
      end else if (kind == "hb" || kind == "stuck") begin
        wd_apply_timed(now);
      end else begin
        tb_fail($sformatf("stimulus line %0d: unknown timed command %0s", stim_line_number, kind));
      end
    end
  endtask

  // Count and check accepts and decisions at the end of a cycle
  task monitor_accept(input integer now);
    begin
      if (trigger_accept_o === 1'bx) begin
        tb_fail($sformatf("trigger_accept_o unknown in cycle %0d", now));
      end
      if (trigger_accept_o === 1'b1) begin
        accepts_seen = accepts_seen + 1;
        if (!(dut.decide_stb === 1'b1 && dut.decide_class === `TK_CLASS_ACCEPTED)) begin
          tb_fail($sformatf("accept in cycle %0d outside an ACCEPTED decision", now));
        end
      end
      if (timed_go && now >= origin_cycle) begin
        if (trigger_accept_o === 1'b1) begin
          accepts_after_origin = accepts_after_origin + 1;
          if (!invariant_only) begin
            if (acc_ptr < acc_count && acc_exp[acc_ptr] == now) begin
              acc_ptr = acc_ptr + 1;
            end else begin
              tb_fail($sformatf("accept in cycle %0d, next expected accept %0d", now,
                                acc_ptr < acc_count ? acc_exp[acc_ptr] : -1));
            end
          end
          while (score_ptr < score_count && score_cycle[score_ptr] < now) begin
            score_ptr = score_ptr + 1;
          end
          if (score_ptr < score_count && score_cycle[score_ptr] == now) begin
            score_hit[score_ptr] = 1'b1;
          end
        end else if (!invariant_only && acc_ptr < acc_count && acc_exp[acc_ptr] <= now) begin
          tb_fail($sformatf("no accept in cycle %0d", acc_exp[acc_ptr]));
        end
      end
    end
  endtask

  // Place the lines of a timed commit once its COMMIT_TIME read completes, and
  // keep the values of timed snapshots
  task monitor_commit_reads(input integer now);
    integer slot;
    begin
      while (commit_read_head != commit_read_tail &&
             apb_head > commit_read_ticket[commit_read_head%16]) begin
        slot = commit_read_ticket[commit_read_head%16] % APB_Q;
        if (apb_r_err[slot]) tb_fail("COMMIT_TIME read completed with PSLVERR");
        commit_read_head = commit_read_head + 1;
        resolve_relative(commit_read_head, apb_r_data[slot], now);
      end
      while (snap_done < snap_count && apb_head > snap_ticket[snap_done] + 1) begin
        slot = snap_ticket[snap_done] % APB_Q;
        if (apb_r_err[slot] || apb_r_err[(slot+1)%APB_Q]) begin
          tb_fail("timed snapshot read with PSLVERR");
        end
        snap_elapsed_timed[snap_done] = apb_r_data[slot];
        snap_dead_timed[snap_done] = apb_r_data[(slot+1)%APB_Q];
        snap_done = snap_done + 1;
      end
      if (m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1 && sink_count == 0 &&
          !invariant_only && msg_any < 0 && sink_msgs < msg_exp_count &&
          msg_rel[sink_msgs] >= 0) begin
        tb_fail($sformatf("message %0d starts in cycle %0d before COMMIT_TIME %0d was read",
                          sink_msgs, now, msg_rel[sink_msgs]));
      end
    end
  endtask

  // Track mask changes for the masking time
  task monitor_mask(input integer now);
    integer r;
    begin
      if (dut.ro_mask !== mask_prev) begin
        for (r = 0; r < N_RO; r = r + 1) begin
          if (dut.ro_mask[r] === 1'b1 && mask_prev[r] !== 1'b1 && mask_rise[r] < 0 && timed_go) begin
            mask_rise[r] = now;
            $display("[%0d] readout %0d masked", now, r);
          end
        end
        mask_prev = dut.ro_mask;
      end
    end
  endtask

  // Drive one cycle and check the one before
  always @(posedge clk) begin
    total_edges = total_edges + 1;
    if (force_hold > 0) begin
      force_hold = force_hold - 1;
`ifndef TB_SYSTF
      if (force_hold == 0) $asserton;
`endif
    end
    if (running && !quiesce) begin
      monitor_commit_reads(cyc);
      monitor_accept(cyc);
      sink_sample(cyc, 1'b0);
      monitor_mask(cyc);
      local_monitor(cyc);
      wd_monitor(cyc);
      if (s_apb_pready === 1'bx && s_apb_psel) begin
        tb_fail($sformatf("PREADY unknown in cycle %0d", cyc));
      end
      if (accepts_seen == 0 && m_axis_tvalid === 1'b1) begin
        tb_fail($sformatf("TVALID high in cycle %0d before any accept since the global reset", cyc));
      end
    end else if (reset_settled) begin
      sink_sample(cyc, 1'b1);
      if (trigger_accept_o !== 1'b0 || s_apb_pready !== 1'b0 || fault_irq_o !== 1'b0) begin
        tb_fail("an output is not low during the global reset");
      end
    end

    if (rst_n === 1'b1) begin
      low_edges = 0;
      if (high_edges < 2) high_edges = high_edges + 1;
    end else begin
      high_edges = 0;
      low_edges = low_edges + 1;
      if (low_edges >= 3) reset_settled = 1'b1;
    end

    if (high_edges >= 2) begin
      cyc = running ? cyc + 1 : 0;
      if (!running) $display("[0] reset released");
      running = 1'b1;
      quiesce = 1'b0;
      reset_settled = 1'b0;
    end else begin
      running = 1'b0;
      cyc = -1;
    end

    if (running && cyc > watchdog_limit) begin
      tb_fail($sformatf("watchdog: cycle %0d reached", cyc));
    end

    if (running) begin
      if (mtime_strobe) begin
        mission_time_valid_i <= 1'b0;
        mtime_strobe = 1'b0;
      end
      // Assert rst_n in this cycle and leave the bus, the links and the readouts as they are
      if (global_reset_at > 0 && pass_number == 0 && cyc == global_reset_at) begin
        $display("[%0d] global reset in mid-traffic, PSEL %0d PENABLE %0d TVALID %0d TREADY %0d", cyc,
                 s_apb_psel, s_apb_penable, m_axis_tvalid, m_axis_tready);
        if (global_reset_drop && !s_apb_psel) begin
          tb_fail("no transfer on the bus to drop at the global reset");
        end
        rst_n <= 1'b0;
        pass_abort = 1'b1;
        quiesce = 1'b1;
        timed_go = 1'b0;
        timed_have = 1'b0;
        apb_drop_queue;
      end
      while (timed_go && timed_have && !timed_is_end && timed_cycle <= cyc && !failed) begin
        if (timed_cycle < cyc) begin
          tb_fail($sformatf("stimulus line %0d: cycle %0d already passed", stim_line_number,
                            timed_cycle));
        end
        apply_timed(cyc);
        read_timed_line;
      end
      if (timed_go && timed_have && timed_is_end && timed_cycle <= cyc && !end_reached) begin
        end_reached = 1'b1;
        end_cycle = cyc;
        upset_on = 1'b0;
        watchdog_limit = cyc + END_WATCHDOG;
        $display("[%0d] end of stimulus", cyc);
      end
      if (upset_on && cyc >= upset_next) begin
        upset_due = 1'b1;
        upset_next = upset_next + upset_every;
      end
      readout_i <= ro_level;
      wd_drive(cyc);
      if (!quiesce) apb_step(cyc);
      else if (global_reset_drop) apb_drop_pins;
      else apb_hold_pins;
      link_drive(cyc);
      if (end_reached || tready_policy == 0) m_axis_tready <= 1'b1;
      else if (tready_policy == 1) m_axis_tready <= 1'b0;
      else m_axis_tready <= tready_draw(tready_permille);
    end else if (reset_settled) begin
      link_data_i <= {8 * N_TOWERS{1'b0}};
      s_apb_psel <= 1'b0;
      s_apb_penable <= 1'b0;
      apb_state = APB_IDLE;
    end else begin
      apb_hold_pins;
      apb_state = APB_IDLE;
    end

    // Wake the write slot
    if (upset_due || force_due || named_once_due || hb_due || when_armed ||
        (named_on && cyc >= named_next)) begin
      ->deposit_wake;
    end
  end

  // Parse an upset by name pattern and check that the pattern matches
  task upset_named_command(input integer now);
    integer items;
    integer c;
    integer a;
    integer b;
    reg [8*64-1:0] word;
    reg [8*64-1:0] kind;
    reg [8*512-1:0] text;
    string pattern;
    begin
      text = 0;
      a = 0;
      b = 0;
      kind = 0;
      items = $sscanf(timed_line, "%s %d %s", word, c, kind);

      // Scan each form on its own, because Verilator returns -1 when the line
      // ends before the format does
      if (kind == "upset_at") items = $sscanf(timed_line, "%s %d %s %s %d", word, c, kind, text, a);
      else items = $sscanf(timed_line, "%s %d %s %s %d %d", word, c, kind, text, a, b);
      pattern = $sformatf("%0s", text);
      if (kind == "upset_named" && pattern == "off") begin
        named_on = 1'b0;
      end else if ((kind == "upset_named" && (items != 6 || a <= 0)) ||
                   (kind == "upset_at" && (items != 5 || named_once_due))) begin
        tb_fail($sformatf("stimulus line %0d: bad %0s command", stim_line_number, kind));
      end else if (`TB_UPSET_MATCH(pattern, kind == "upset_at" ? a : b) == 0) begin
        tb_fail($sformatf("a part of upset pattern %0s matches no triplet or memory word", pattern));
      end else if (kind == "upset_at") begin
        named_once = pattern;
        named_once_due = 1'b1;
      end else begin
        named_pattern = pattern;
        named_on = 1'b1;
        named_every = a;
        named_next = now;
        $display("[%0d] upsets by pattern %0s every %0d cycles", now, pattern, a);
      end
    end
  endtask

  // Arm one flip of a pattern for the first cycle in which a design signal is high
  task upset_when_command(input integer now);
    integer items;
    integer c;
    integer a;
    integer b;
    reg [8*64-1:0] word;
    reg [8*64-1:0] kind;
    reg [8*512-1:0] signal_text;
    reg [8*512-1:0] text;
    begin
      signal_text = 0;
      text = 0;
      items = $sscanf(timed_line, "%s %d %s %s %s %d %d", word, c, kind, signal_text, text, a, b);
      if (items != 7 || b <= 0 || when_armed) begin
        tb_fail($sformatf("stimulus line %0d: bad upset_when command", stim_line_number));
      end
      when_signal = $sformatf("%0s", signal_text);
      when_pattern = $sformatf("%0s", text);
      when_seed = a;
      when_limit = now + b;
      if (`TB_SIGNAL_HIGH(when_signal) < 0) begin
        tb_fail($sformatf("upset_when: no signal %0s", when_signal));
      end
      if (`TB_UPSET_MATCH(when_pattern, when_seed) == 0) begin
        tb_fail($sformatf("a part of upset pattern %0s matches no target", when_pattern));
      end
      when_armed = 1'b1;
    end
  endtask

  // Flip one target of a pattern and count what it hit
  task upset_named_flip(input string pattern);
    integer hit;
    integer k;
    begin
      hit = `TB_UPSET_NAMED(pattern);
      if (hit < 0) tb_fail($sformatf("upset pattern %0s has no target", pattern));
      if (hit == 0) named_copies = named_copies + 1;
      else named_words = named_words + 1;
      upset_done = upset_done + 1;
      for (k = 0; k < mismatch_slots; k = k + 1) begin
        if (hit == 0 && mismatch_state[k] == 2 && `TB_UPSET_LAST_MATCHES(mismatch_glob[k]) != 0) begin
          mismatch_copies[k] = mismatch_copies[k] + 1;
        end
      end
    end
  endtask

  // Start the read of a mismatch count, at its mark or at its check
  task mismatch_command(input integer now);
    integer items;
    integer c;
    integer a;
    integer b;
    integer k;
    integer slot;
    reg [8*64-1:0] word;
    reg [8*64-1:0] kind;
    reg [8*512-1:0] text;
    reg [31:0] addr;
    begin
      text = 0;
      items = $sscanf(timed_line, "%s %d %s %h %d %d %s", word, c, kind, addr, a, b, text);
      if (items != 7 || a < 0 || b < 1 || a + b > 32) begin
        tb_fail($sformatf("stimulus line %0d: bad %0s", stim_line_number, kind));
      end
      slot = -1;
      if (kind == "mismatch_mark") begin
        if (mismatch_slots >= MISMATCH_SLOTS) tb_fail("too many mismatch counts");
        slot = mismatch_slots;
        mismatch_slots = mismatch_slots + 1;
        mismatch_addr[slot] = addr[15:0];
        mismatch_lsb[slot] = a;
        mismatch_width[slot] = b;
        mismatch_glob[slot] = $sformatf("%0s", text);
        mismatch_copies[slot] = 0;
        mismatch_state[slot] = 1;
      end else begin
        for (k = 0; k < mismatch_slots; k = k + 1) begin
          if (mismatch_state[k] == 2 && mismatch_addr[k] == addr[15:0] && mismatch_lsb[k] == a &&
              mismatch_glob[k] == $sformatf("%0s", text)) begin
            slot = k;
          end
        end
        if (slot < 0) tb_fail($sformatf("stimulus line %0d: mismatch_check without its mark", stim_line_number));
        mismatch_state[slot] = 3;
      end
      mismatch_ticket[slot] = apb_push(1'b0, addr[15:0], 32'h0, 32'h0, APB_RAW, now);
    end
  endtask

  // Check the PREADY bound and read the mismatch counts
  always @(negedge clk) begin : named_upsets
    integer k;
    if (running && apb_bound > 0 && apb_state == APB_ACCESS && cyc - apb_cur_setup > apb_bound) begin
      tb_fail($sformatf("access to %h started in cycle %0d has no PREADY after %0d cycles",
                        apb_cur_addr, apb_cur_setup, apb_bound));
    end
    for (k = 0; k < mismatch_slots; k = k + 1) begin
      if ((mismatch_state[k] == 1 || mismatch_state[k] == 3) && apb_head > mismatch_ticket[k]) begin
        mismatch_check_read(k);
      end
    end
  end

  // Compare the growth of a mismatch count with the triplet copies hit meanwhile
  task mismatch_check_read(input integer k);
    reg [31:0] field;
    reg [31:0] grown;
    reg [31:0] mask;
    integer slot;
    begin
      slot = mismatch_ticket[k] % APB_Q;
      mask = mismatch_width[k] == 32 ? 32'hFFFF_FFFF : (32'h1 << mismatch_width[k]) - 1;
      if (apb_r_err[slot]) tb_fail("mismatch count read completed with PSLVERR");
      field = (apb_r_data[slot] >> mismatch_lsb[k]) & mask;
      if (mismatch_state[k] == 1) begin
        mismatch_start[k] = field;
        mismatch_state[k] = 2;
      end else begin
        mismatch_state[k] = 4;
        grown = (field - mismatch_start[k]) & mask;
        $display("[%0d] count %h grew by %0d for %0d copies hit in %0s", cyc, mismatch_addr[k],
                 grown, mismatch_copies[k], mismatch_glob[k]);
        if (grown != mismatch_copies[k]) begin
          tb_fail($sformatf("count %h grew by %0d, expected %0d for the copies hit in %0s",
                            mismatch_addr[k], grown, mismatch_copies[k], mismatch_glob[k]));
        end
      end
    end
  endtask

  // Fail a mismatch count that was marked and never checked
  task mismatch_final;
    integer k;
    begin
      for (k = 0; k < mismatch_slots; k = k + 1) begin
        if (mismatch_state[k] != 4) begin
          tb_fail($sformatf("mismatch count %h was not read back", mismatch_addr[k]));
        end
      end
    end
  endtask

  // Deposit upsets, forced words and heartbeat levels between the clock edges. The
  // upsets go through VPI, and Verilator re-evaluates the logic behind the triplet
  // copies only at the falling edge (tb.vlt), so they are written before that edge,
  // never at it. The slot is woken only in cycles with a write, because every extra
  // time step runs the input logic of the whole design once more.
  always begin : deposits
    @(deposit_wake);
    #(WRITE_DELAY);
    if (!timed_go || end_reached) begin
      named_on = 1'b0;
      named_once_due = 1'b0;
    end
    if (named_once_due) begin
      named_once_due = 1'b0;
      upset_named_flip(named_once);
    end
    if (when_armed && timed_go && !end_reached) begin
      if (`TB_SIGNAL_HIGH(when_signal) == 1) begin
        when_armed = 1'b0;
        $display("[%0d] %0s high", cyc, when_signal);
        if (`TB_UPSET_MATCH(when_pattern, when_seed) == 0) tb_fail("upset_when: no target");
        upset_named_flip(when_pattern);
      end else if (cyc >= when_limit) begin
        when_armed = 1'b0;
        tb_fail($sformatf("upset_when: %0s not high by cycle %0d", when_signal, when_limit));
      end
    end else if (when_armed) begin
      when_armed = 1'b0;
      tb_fail("upset_when: stimulus ended before its signal was high");
    end
    if (named_on && cyc >= named_next) begin
      named_next = named_next + named_every;
      upset_named_flip(named_pattern);
    end
    if (force_due) begin
      force_due = 1'b0;
      // The bound checker of the forced word sees its value change with no load,
      // so assertions stay off for the next three edges
`ifndef TB_SYSTF
      $assertoff;
`endif
      force_hold = 3;
      if (`TB_CFG_FORCE(force_word, force_value) < 0) begin
        tb_fail($sformatf("no active configuration word %0d to force", force_word));
      end
      $display("[%0d] active word %0d forced to %h", cyc, force_word, force_value);
    end
    if (upset_due) begin
      upset_due = 1'b0;
      if (`TB_UPSET_FLIP(upset_kind) < 0) begin
        tb_fail("no upset target of the requested kind");
      end
      upset_done = upset_done + 1;
    end
    if (hb_due) heartbeat_deposit;
  end

  // Wait for a number of cycles
  task wait_cycles(input integer count);
    integer i;
    begin
      for (i = 0; i < count && !pass_abort; i = i + 1) @(posedge clk);
    end
  endtask

  // Host commit: request, poll until done, then read the commit time
  task do_commit(input refused_expected);
    reg [31:0] ctrl;
    reg [31:0] status;
    integer polls;
    begin
      apb_read_ok(`TK_REG_CTRL, ctrl);
      apb_write(`TK_REG_CTRL, (ctrl & 32'hFFFF_FFFE) | 32'h1, APB_W_OK);
      status = 32'h1;
      polls = 0;
      while (status[0] && !pass_abort) begin
        apb_read_ok(`TK_REG_STATUS, status);
        polls = polls + 1;
        if (polls > 20000) tb_fail("COMMIT_BUSY never cleared");
      end
      if (status[1] !== refused_expected) begin
        tb_fail($sformatf("commit: COMMIT_REFUSED is %0d, expected %0d (STATUS %h)", status[1],
                          refused_expected, status));
      end
      apb_read_ok(`TK_REG_COMMIT_TIME, commit_time);
      commit_time_known = 1'b1;
      $display("[%0d] commit done, refused %0d, COMMIT_TIME %0d", cyc, status[1], commit_time);
    end
  endtask

  // Take a counter snapshot with a write whose setup phase is in cycle start
  task take_snapshot(input integer index, input integer start);
    integer ticket;
    reg [31:0] lo;
    reg [31:0] hi;
    begin
      ticket = apb_push(1'b1, `TK_REG_CNT_SNAP, 32'h1, 32'h0, APB_W_OK, start);
      apb_wait(ticket);
      snap_write_start[index] = apb_r_setup[ticket%APB_Q];
      snap_write_end[index] = apb_r_done[ticket%APB_Q];
      if (start >= 0 && snap_write_start[index] != start && !pass_abort) begin
        tb_fail($sformatf("snapshot write started in cycle %0d, not %0d", snap_write_start[index],
                          start));
      end
      apb_read_ok(`TK_REG_ELAPSED_LO, lo);
      apb_read_ok(`TK_REG_ELAPSED_HI, hi);
      snap_elapsed[index] = {hi[15:0], lo};
      apb_read_ok(`TK_REG_LIVE_LO, lo);
      apb_read_ok(`TK_REG_LIVE_HI, hi);
      snap_live[index] = {hi[15:0], lo};
      apb_read_ok(`TK_REG_DEAD_LO, lo);
      apb_read_ok(`TK_REG_DEAD_HI, hi);
      snap_dead[index] = {hi[15:0], lo};
      if (pass_abort) begin
        // the pass was cut by the global reset
      end else if (snap_elapsed[index] < snap_write_start[index] ||
                   snap_elapsed[index] > snap_write_end[index]) begin
        tb_fail($sformatf("snapshot ELAPSED %0d outside the write, cycles %0d to %0d",
                          snap_elapsed[index], snap_write_start[index], snap_write_end[index]));
      end else if (snap_live[index] + snap_dead[index] !== snap_elapsed[index]) begin
        tb_fail($sformatf("LIVE %0d + DEAD %0d != ELAPSED %0d", snap_live[index],
                          snap_dead[index], snap_elapsed[index]));
      end
      $display("[%0d] snapshot %0d: ELAPSED %0d LIVE %0d DEAD %0d", cyc, index,
               snap_elapsed[index], snap_live[index], snap_dead[index]);
    end
  endtask

  // Setup phase up to origin
  task run_setup;
    integer n;
    integer items;
    integer a;
    integer i;
    integer ticket;
    reg [8*64-1:0] word;
    reg [31:0] h[0:2];
    reg done;
    begin
      done = 1'b0;
      while (!done && !pass_abort) begin
        if ($feof(stim_fd)) tb_fail("stimulus ends before origin");
        line = 0;
        n = $fgets(line, stim_fd);
        stim_line_number = stim_line_number + 1;
        word = 0;
        items = $sscanf(line, "%s", word);
        if (n == 0 || items < 1 || first_char(word) == "#") begin
          // skip
        end else if (word == "reset") begin
          // The long form writes a shadow word in the first cycle, reads it back and restores it.
          // Scan it on its own, because Verilator returns -1 when the line ends before the format.
          items = $sscanf(line, "%s %d", word, a);
          if (items != 2 || a < 4) tb_fail("bad reset command");
          items = $sscanf(line, "%s %d %h %h %h", word, a, h[0], h[1], h[2]);
          if (items != 5) items = 2;
          @(posedge clk);
          rst_n <= 1'b0;
          for (i = 0; i < a; i = i + 1) @(posedge clk);
`ifndef TB_SYSTF
          if (force_hold == 0) $asserton;
`endif
          rst_n <= 1'b1;

          // Access in the first cycle after the reset, held through INIT
          if (items == 5) begin
            ticket = apb_push(1'b1, h[0][15:0], h[1], 32'h0, APB_W_OK, 0);
          end else begin
            ticket = apb_push(1'b0, `TK_REG_ID, `TK_ID_VALUE, 32'hFFFF_FFFF, APB_R_CHECK, 0);
          end
          apb_wait(ticket);
          if (!pass_abort && apb_r_setup[ticket%APB_Q] != 0) begin
            tb_fail($sformatf("first access after reset started in cycle %0d",
                              apb_r_setup[ticket%APB_Q]));
          end
          if (!pass_abort && apb_r_done[ticket%APB_Q] < INIT_CYCLES) begin
            tb_fail($sformatf("first access after reset had PREADY high in cycle %0d, inside INIT",
                              apb_r_done[ticket%APB_Q]));
          end
          $display("[%0d] %0s in the first cycle after reset done in cycle %0d", cyc,
                   items == 5 ? "write" : "access", apb_r_done[ticket%APB_Q]);

          // Read the first write back, restore the reset value and identify the block
          if (items == 5 && !pass_abort) begin
            ticket = apb_push(1'b0, h[0][15:0], h[1], 32'hFFFF_FFFF, APB_R_CHECK, 0);
            apb_wait(ticket);
            apb_write(h[0][15:0], h[2], APB_W_OK);
            ticket = apb_push(1'b0, `TK_REG_ID, `TK_ID_VALUE, 32'hFFFF_FFFF, APB_R_CHECK, 0);
            apb_wait(ticket);
            $display("[%0d] first write read back, word restored", cyc);
          end
        end else if (word == "wr" || word == "wr_err") begin
          items = $sscanf(line, "%s %h %h", word, h[0], h[1]);
          if (items != 3) tb_fail($sformatf("stimulus line %0d: bad write", stim_line_number));
          apb_write(h[0][15:0], h[1], word == "wr" ? APB_W_OK : APB_W_ERR);
        end else if (word == "rd") begin
          items = $sscanf(line, "%s %h %h %h", word, h[0], h[1], h[2]);
          if (items != 4) tb_fail($sformatf("stimulus line %0d: bad read", stim_line_number));
          ticket = apb_push(1'b0, h[0][15:0], h[1], h[2], APB_R_CHECK, 0);
          apb_wait(ticket);
        end else if (word == "rd_err") begin
          items = $sscanf(line, "%s %h", word, h[0]);
          if (items != 2) tb_fail($sformatf("stimulus line %0d: bad read", stim_line_number));
          ticket = apb_push(1'b0, h[0][15:0], 32'h0, 32'h0, APB_R_ERR, 0);
          apb_wait(ticket);
        end else if (word == "commit") begin
          do_commit(1'b0);
        end else if (word == "commit_refused") begin
          do_commit(1'b1);
        end else if (word == "origin") begin
          items = $sscanf(line, "%s %d", word, a);
          if (items != 2) tb_fail("bad origin command");
          if (cyc >= a - 1) begin
            tb_fail($sformatf("origin %0d already passed in cycle %0d", a, cyc));
          end
          origin_cycle = a;
          if (commit_time_known) resolve_relative(0, commit_time, cyc);
          $display("[%0d] setup done, origin %0d", cyc, a);
          done = 1'b1;
        end else begin
          tb_fail($sformatf("stimulus line %0d: unknown setup command %0s", stim_line_number, word));
        end
      end
    end
  endtask

  // Reset every piece of testbench state that a pass uses
  task reset_pass_state;
    integer r;
    begin
      pass_abort = 1'b0;
      timed_go = 1'b0;
      timed_have = 1'b0;
      end_reached = 1'b0;
      origin_cycle = 32'h7FFF_FFFF;
      commit_time_known = 1'b0;
      commit_read_head = 0;
      commit_read_tail = 0;
      snap_count = 0;
      snap_done = 0;
      tready_policy = 0;
      accepts_seen = 0;
      accepts_after_origin = 0;
      acc_ptr = 0;
      score_ptr = 0;
      sink_msgs = 0;
      sink_closed = 0;
      sink_retries = 0;
      sink_event_known = 1'b0;
      upset_on = 1'b0;
      upset_due = 1'b0;
      force_due = 1'b0;
      stim_line_number = 0;
      link_reset;
      sink_reset;
      for (r = 0; r < N_RO; r = r + 1) begin
        ro_first_high[r] = -1;
        ro_last_level[r] = 0;
        mask_rise[r] = -1;
      end
    end
  endtask

  // Final snapshot, registers and the run summary
  task final_checks;
    integer i;
    integer expected_dead;
    integer hits;
    reg [31:0] value;
    reg [47:0] live_delta;
    reg [47:0] dead_delta;
    integer span;
    begin
      take_snapshot(1, -1);
      live_delta = snap_live[1] - snap_live[0];
      dead_delta = snap_dead[1] - snap_dead[0];
      span = snap_elapsed[1] - snap_elapsed[0];
      if (!invariant_only) begin
        check_resolved;
        if (dead_total_seen &&
            dead_between(dead_total_start, dead_total_end) != dead_total_count) begin
          tb_fail($sformatf("expected file: dead runs sum to %0d, dead_cycles says %0d",
                            dead_between(dead_total_start, dead_total_end), dead_total_count));
        end
        expected_dead = dead_between(snap_elapsed[0], snap_elapsed[1]);
        if (dead_delta != expected_dead || live_delta != span - expected_dead) begin
          tb_fail($sformatf("DEAD grew by %0d and LIVE by %0d over cycles %0d to %0d, expected %0d and %0d",
                            dead_delta, live_delta, snap_elapsed[0], snap_elapsed[1], expected_dead,
                            span - expected_dead));
        end
        if (acc_ptr != acc_count) begin
          tb_fail($sformatf("%0d of %0d expected accepts seen", acc_ptr, acc_count));
        end
      end
      $display("[%0d] deadtime: %0d dead and %0d live cycles between the snapshots", cyc,
               dead_delta, live_delta);
      if (!invariant_only) check_timed_snaps;
      // Counts are exact only where the whole case is predicted
      for (i = 0; i < (invariant_only ? 0 : reg_count); i = i + 1) begin
        apb_read_ok(reg_addr[i], value);
        if ((value & reg_mask[i]) !== (reg_value[i] & reg_mask[i])) begin
          tb_fail($sformatf("register %h is %h, expected %h under mask %h", reg_addr[i], value,
                            reg_value[i], reg_mask[i]));
        end
      end
      for (i = 0; i < (invariant_only ? 0 : delta_count); i = i + 1) begin
        apb_read_ok(delta_addr[i], value);
        if (value - delta_start[i] !== delta_value[i]) begin
          tb_fail($sformatf("register %h grew by %0d, expected %0d", delta_addr[i],
                            value - delta_start[i], delta_value[i]));
        end
      end
      if (!invariant_only && reg_count + delta_count > 0) begin
        $display("[%0d] %0d registers checked", cyc, reg_count + delta_count);
      end
      if (score_count > 0) begin
        hits = 0;
        for (i = 0; i < score_count; i = i + 1) begin
          if (score_hit[i]) hits = hits + 1;
          else $display("missed gamma-like event: accept expected in cycle %0d", score_cycle[i]);
        end
        $display("acceptance: %0d of %0d clean-run accepts kept (%0d.%01d percent), %0d required",
                 hits, score_count, (1000 * hits / score_count) / 10,
                 (1000 * hits / score_count) % 10, score_min);
        if (1000 * hits < score_min * score_count) begin
          tb_fail($sformatf("acceptance %0d of %0d below %0d per mille", hits, score_count,
                            score_min));
        end
      end
      mask_report;
      mismatch_final;
      local_final;
      wd_final;
    end
  endtask

  // Dead cycles between timed snapshots, which place the dead runs to the cycle
  task check_timed_snaps;
    integer k;
    reg [31:0] elapsed_prev;
    reg [31:0] dead_prev;
    begin
      elapsed_prev = snap_elapsed[0][31:0];
      dead_prev = snap_dead[0][31:0];
      if (snap_done != snap_count) tb_fail("a timed snapshot did not complete");
      for (k = 0; k < snap_done; k = k + 1) begin
        if (snap_dead_timed[k] - dead_prev !==
            dead_between(elapsed_prev, snap_elapsed_timed[k])) begin
          tb_fail($sformatf("DEAD grew by %0d over cycles %0d to %0d, expected %0d",
                            snap_dead_timed[k] - dead_prev, elapsed_prev, snap_elapsed_timed[k],
                            dead_between(elapsed_prev, snap_elapsed_timed[k])));
        end
        elapsed_prev = snap_elapsed_timed[k];
        dead_prev = snap_dead_timed[k];
      end
      if (snap_count > 0) $display("[%0d] %0d timed snapshots checked", cyc, snap_count);
    end
  endtask

  // Masking time of every readout that went high and was masked
  task mask_report;
    reg [31:0] window;
    reg [31:0] status;
    integer r;
    integer delay;
    integer limit;
    begin
      apb_read_ok(`TK_REG_HM_WINDOW, window);
      limit = 2 * 256 * window[15:0];
      for (r = 0; r < N_RO; r = r + 1) begin
        if (mask_rise[r] >= 0 && ro_first_high[r] >= 0) begin
          delay = mask_rise[r] - ro_first_high[r];
          apb_read_ok(`TK_REG_HM_STATUS_BASE + 4 * r, status);
          $display("masking time: readout %0d active from cycle %0d, masked in cycle %0d, after %0d cycles (%0d.%02d rate windows), HM_STATUS %h",
                   r, ro_first_high[r], mask_rise[r], delay, delay / (256 * window[15:0]),
                   (100 * delay / (256 * window[15:0])) % 100, status);
          if (score_count > 0 && delay > limit) begin
            tb_fail($sformatf("readout %0d masked after %0d cycles, over two rate windows", r,
                              delay));
          end
        end else if (score_count > 0 && ro_first_high[r] >= 0 && ro_last_level[r] != 0 &&
                     end_cycle - ro_first_high[r] > limit) begin
          tb_fail($sformatf("readout %0d stuck high since cycle %0d and never masked", r,
                            ro_first_high[r]));
        end
      end
    end
  endtask

  // One pass over the case
  task run_pass;
    integer i;
    reg [31:0] value;
    begin
      reset_pass_state;
      stim_fd = $fopen(stim_path, "r");
      if (stim_fd == 0) tb_fail($sformatf("cannot open %0s", stim_path));
      run_setup;
      if (!pass_abort) begin
        read_timed_line;
        timed_go = 1'b1;
        // Upsets asked for on the command line run over the whole timed phase
        if (plus_upset_every > 0) begin
          `TB_UPSET_SEED(plus_upset_seed, upset_used_words);
          upset_kind = plus_upset_kind;
          upset_every = plus_upset_every;
          upset_next = origin_cycle + plus_upset_every;
          upset_on = 1'b1;
          $display("[%0d] upsets of kind %0d every %0d cycles from cycle %0d", cyc, upset_kind,
                   upset_every, upset_next);
        end
        take_snapshot(0, origin_cycle);
        for (i = 0; i < delta_count; i = i + 1) begin
          apb_read_ok(delta_addr[i], value);
          delta_start[i] = value;
        end
      end
      while (!end_reached && !pass_abort) @(posedge clk);
      if (!pass_abort) begin
        $display("[%0d] waiting for the messages", cyc);
        while (!pass_abort && !(sink_msgs >= (invariant_only ? accepts_seen :
                                              (msg_any >= 0 ? msg_any : msg_exp_count)) &&
                                sink_count == 0 && !sink_retry_due && m_axis_tvalid !== 1'b1)) begin
          @(posedge clk);
        end
        wait_cycles(16);
        if (!invariant_only && sink_msgs != (msg_any >= 0 ? msg_any : msg_exp_count)) begin
          tb_fail($sformatf("%0d messages, expected %0d", sink_msgs,
                            msg_any >= 0 ? msg_any : msg_exp_count));
        end
        if (sink_msgs != accepts_seen) begin
          tb_fail($sformatf("%0d messages for %0d accepts", sink_msgs, accepts_seen));
        end
      end
      $fclose(stim_fd);
    end
  endtask

  initial begin
    failed = 1'b0;
    quiesce = 1'b0;
    cyc = -1;
    running = 1'b0;
    reset_settled = 1'b0;
    high_edges = 0;
    low_edges = 0;
    total_edges = 0;
    pass_number = 0;
    apb_tail = 0;
    apb_head = 0;
    apb_next_ready = -1;
    apb_state = APB_IDLE;
    apb_hold_until = 0;
    apb_pri_valid = 1'b0;
    apb_pri_active = 1'b0;
    upset_done = 0;
    named_on = 1'b0;
    named_once_due = 1'b0;
    when_armed = 1'b0;
    named_copies = 0;
    named_words = 0;
    apb_bound = 0;
    mismatch_slots = 0;
    force_hold = 0;
    force_due = 1'b0;
    mtime_strobe = 1'b0;
    mask_prev = {N_RO{1'b0}};
    watchdog_limit = 5000000;
    end_cycle = 0;
    test_name = "tb";
    stim_path = 0;
    exp_path = 0;
    force_invariant = 1'b0;
    global_reset_at = 0;
    global_reset_drop = 1'b0;
    upset_used_words = `TK_BANK_ROWS;
    allow_cut = 1'b0;
    if (!$value$plusargs("name=%s", test_name)) test_name = "tb";
    if (!$value$plusargs("stim=%s", stim_path)) begin
      tb_fail("no +stim= given");
    end
    if (!$value$plusargs("exp=%s", exp_path)) begin
      tb_fail("no +exp= given");
    end
    if ($test$plusargs("invariant_only")) force_invariant = 1'b1;
    if (!$value$plusargs("global_reset_at=%d", global_reset_at)) global_reset_at = 0;
    if ($test$plusargs("global_reset_drop")) global_reset_drop = 1'b1;
    if (!$value$plusargs("max_cycles=%d", watchdog_limit)) watchdog_limit = 5000000;
    if (!$value$plusargs("upset_words=%d", upset_used_words)) upset_used_words = `TK_BANK_ROWS;
    if (!$value$plusargs("upset_every=%d", plus_upset_every)) plus_upset_every = 0;
    if (!$value$plusargs("upset_kind=%d", plus_upset_kind)) plus_upset_kind = 3;
    if (!$value$plusargs("upset_seed=%d", plus_upset_seed)) plus_upset_seed = 1;
    local_setup;
    wd_setup;

    // Quiet ports before the first reset. The reset synchronizers start from
    // random flops, so the checkers wait until the reset has been held.
`ifndef TB_SYSTF
    $assertoff;
`endif
    rst_n = 1'b0;
    readout_i = {N_RO{1'b0}};
    ro_level = {N_RO{1'b0}};
    link_data_i = {8 * N_TOWERS{1'b0}};
    pps_i = 1'b0;
    mission_time_i = 32'h0;
    mission_time_valid_i = 1'b0;
    busy_i = 1'b0;
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
    s_apb_paddr = 16'h0;
    s_apb_pwdata = 32'h0;
    s_apb_pstrb = 4'h0;
    s_apb_pprot = 3'h0;
    m_axis_tready = 1'b1;

    wall_start = `TB_WALL();
    $display("test %0s: stimulus %0s, expected %0s", test_name, stim_path, exp_path);
    load_expect(exp_path);

    // Zero the macro models, which stands in for the weight load at power-up
    #1;
    i_macros = `TB_MEM_CLEAR();
    $display("zeroed %0d memory macros", i_macros);
    if (i_macros == 0) tb_fail("no memory macro found to initialize");

    run_pass;
    if (pass_abort) begin
      pass_number = 1;
      $display("[%0d] running the case again after the global reset", cyc);
      readout_i <= {N_RO{1'b0}};
      ro_level = {N_RO{1'b0}};
      busy_i <= 1'b0;
      pps_i <= 1'b0;
      run_pass;
      if (pass_abort) tb_fail("second pass cut");
    end
    final_checks;
    wall_end = `TB_WALL();
    $display("summary: %0d accepts (%0d after origin), %0d messages, %0d cut, %0d upsets, %0d cycles",
             accepts_seen, accepts_after_origin, sink_msgs, sink_closed, upset_done, total_edges);
    $display("speed: %0d cycles in %0.1f s, %0.0f cycles per second", total_edges,
             wall_end - wall_start, total_edges / (wall_end - wall_start + 1e-9));
    if (!failed) $display("PASS %0s", test_name);
    $finish;
  end

endmodule
