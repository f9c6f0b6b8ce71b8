// Transfers cut by a global reset

localparam int TRANSFER_KINDS = 6;
localparam int KIND_REG_READ = 0;
localparam int KIND_REG_WRITE = 1;
localparam int KIND_SHADOW_READ = 2;
localparam int KIND_SHADOW_WRITE = 3;
localparam int KIND_RATE_READ = 4;
localparam int KIND_WEIGHT_READ = 5;

// The top's reset synchronizer passes rst_n to the unit two cycles after the pin
localparam int SYNC_DELAY = 2;
localparam int FIXED_RATE_DELAY = 2;
localparam int FIXED_WEIGHT_DELAY = 5;
localparam int CUT_READOUT = 77;
localparam bit [31:0] CUT_LATENCY = 32'd150;
localparam bit [31:0] CUT_WDATA = 32'h5A5A_0F0F;
localparam bit [31:0] CUT_ROW = 32'h0000_0009;
localparam bit [31:0] WCMD_READ = 32'h2;

function automatic string kind_name(int kind);
  case (kind)
    KIND_REG_READ: return "register read";
    KIND_REG_WRITE: return "register write";
    KIND_SHADOW_READ: return "shadow read";
    KIND_SHADOW_WRITE: return "shadow write";
    KIND_RATE_READ: return "HM_STATUS read";
    default: return "weight read";
  endcase
endfunction

function automatic bit kind_write(int kind);
  return kind == KIND_REG_WRITE || kind == KIND_SHADOW_WRITE || kind == KIND_WEIGHT_READ;
endfunction

function automatic bit [15:0] kind_addr(int kind);
  case (kind)
    KIND_REG_READ: return `TK_REG_ID;
    KIND_REG_WRITE: return `TK_REG_NN_WDATA_LO;
    KIND_SHADOW_READ, KIND_SHADOW_WRITE: return `TK_REG_LATENCY;
    KIND_RATE_READ: return 16'(`TK_REG_HM_STATUS_BASE + 4 * CUT_READOUT);
    default: return `TK_REG_NN_WCMD;
  endcase
endfunction

function automatic bit [31:0] kind_data(int kind);
  case (kind)
    KIND_REG_WRITE: return CUT_WDATA;
    KIND_SHADOW_WRITE: return CUT_LATENCY;
    KIND_WEIGHT_READ: return WCMD_READ;
    default: return 32'd0;
  endcase
endfunction

// Fix the responder delays and write the row of a weight command
task automatic prepare_kind(int kind);
  if (kind == KIND_WEIGHT_READ) wr(`TK_REG_NN_WADDR, CUT_ROW);
  rate_delay = FIXED_RATE_DELAY;
  wt_delay   = FIXED_WEIGHT_DELAY;
endtask

// Run one access of a kind to its end, check it and return its wait states
task automatic complete_kind(int kind, output int waits);
  bit [31:0] status_word;
  prepare_kind(kind);
  case (kind)
    KIND_REG_READ: rd_check(`TK_REG_ID, `TK_ID_VALUE);
    KIND_REG_WRITE: wr(`TK_REG_NN_WDATA_LO, CUT_WDATA);
    KIND_SHADOW_READ: rd_check(`TK_REG_LATENCY, shadow_img[1]);
    KIND_SHADOW_WRITE: wr(`TK_REG_LATENCY, CUT_LATENCY);
    KIND_RATE_READ: begin
      status_word = {
        3'd0,
        ro_mask[CUT_READOUT],
        hm_automask[CUT_READOUT],
        hm_stuck[CUT_READOUT],
        hm_dead[CUT_READOUT],
        hm_hot[CUT_READOUT],
        8'hA5,
        8'(CUT_READOUT),
        ~8'(CUT_READOUT)
      };
      rd_check(kind_addr(kind), status_word);
    end
    default: wr(`TK_REG_NN_WCMD, WCMD_READ);
  endcase
  waits = last_waits;

  // Read back what the access left
  case (kind)
    KIND_REG_WRITE: rd_check(`TK_REG_NN_WDATA_LO, CUT_WDATA);
    KIND_SHADOW_WRITE: rd_check(`TK_REG_LATENCY, shadow_img[1]);
    KIND_WEIGHT_READ: begin
      rd_check(`TK_REG_NN_RDATA_LO, l1_rdata[31:0]);
      if (l1_rdata[10:0] != CUT_ROW[10:0]) fail("layer 1 saw the wrong row address");
    end
    default: ;
  endcase
endtask

// Cut a transfer after hold cycles of it, as a master reset by rst_n does, and
// assert the unit's reset two cycles later
task automatic cut_transfer(int kind, int hold, int waits, inout int answers);
  bit early = 0;
  bit ready_at_drop;
  int answered = 0;
  int after_waits;
  prepare_kind(kind);

  // Start the transfer
  psel = 1;
  penable = 0;
  pwrite = kind_write(kind);
  paddr = kind_addr(kind);
  pwdata = kind_data(kind);
  pstrb = kind_write(kind) ? 4'hF : 4'h0;
  @(posedge clk);
  #1;

  // Hold it up to the drop
  penable = 1;
  for (int k = 1; k < hold; k++) begin
    if (pready) early = 1;
    @(posedge clk);
    #1;
  end
  if (early) fail($sformatf("%s ended before its drop after %0d cycles", kind_name(kind), hold));

  // Drop the bus and wait for the synchronized reset
  psel = 0;
  penable = 0;
  pwrite = 0;
  paddr = 0;
  pwdata = 0;
  pstrb = 0;
  ready_at_drop = pready;
  for (int k = 0; k < SYNC_DELAY; k++) begin
    if (pready) answered++;
    @(posedge clk);
    #1;
  end
  if (pready) answered++;
  if (hold == waits + 1 && !ready_at_drop)
    fail($sformatf("%s: no PREADY in the drop cycle after %0d cycles", kind_name(kind), hold));
  answers += answered;
  do_reset();

  // Access in the first cycle after the reset
  rd_check(`TK_REG_ID, `TK_ID_VALUE);
  if (last_waits < 440) fail("first access after the reset was not held through the shadow init");

  // The same kind again, with its usual timing
  complete_kind(kind, after_waits);
  if (after_waits != waits)
    fail($sformatf(
         "%s after the reset took %0d wait states, not %0d", kind_name(kind), after_waits, waits));
  $display("[%0d] %s dropped after %0d of %0d cycles, PREADY with PSEL low in %0d", cycle,
           kind_name(kind), hold, waits + 1, answered);
endtask

// Every kind cut at every cycle of its transfer
task automatic test_reset_transfer();
  int waits;
  int answers = 0;
  int trials = 0;
  do_reset();
  rd_check(`TK_REG_ID, `TK_ID_VALUE);

  for (int kind = 0; kind < TRANSFER_KINDS; kind++) begin
    complete_kind(kind, waits);
    $display("[%0d] %s: %0d wait states", cycle, kind_name(kind), waits);
    for (int hold = 1; hold <= waits + 1; hold++) begin
      cut_transfer(kind, hold, waits, answers);
      trials++;
    end
  end

  // Without an answer to a cut transfer the sweep proves nothing
  if (answers == 0) fail("no cut transfer was answered before the reset");
  $display("[%0d] %0d transfers cut, %0d cycles of PREADY with PSEL low", cycle, trials, answers);
endtask
