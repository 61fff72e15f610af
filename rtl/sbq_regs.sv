// =============================================================================
// sbq_regs.sv : APB4 register file
// =============================================================================

module sbq_regs #(
    parameter sbq_pkg::sbq_cfg_t Cfg = sbq_pkg::SbqCfgDefault,
    parameter type wt_req_t = logic,
    localparam int unsigned AddrW = 12,
    localparam int unsigned WordW = 32,
    localparam int unsigned StrbW = WordW / 8,
    localparam int unsigned ProtW = 3,
    localparam int unsigned StatusW = 9,
    localparam int unsigned NumCounters = 9,
    localparam int unsigned LastErrW = 17,
    localparam int unsigned LiveW = 3,
    localparam int unsigned NumBanks = 2,
    localparam int unsigned LoadedW = 4
) (
    input logic clk_i,
    // Also drives pready_o, which is a timed path from the reset flop.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Fence of this domain and the open state of the core, both from the
    // reset controllers
    input logic fence_i,
    input logic core_open_i,

    // The APB reset pin as the bus master sees it. It only qualifies the
    // protocol checks, because a master drops a transfer when the pin falls,
    // some cycles before the synchronized reset reaches this block.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic pin_rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */

    // APB4 target
    input  logic [AddrW-1:0] paddr_i,
    input  logic             psel_i,
    input  logic             penable_i,
    input  logic             pwrite_i,
    input  logic [WordW-1:0] pwdata_i,
    input  logic [StrbW-1:0] pstrb_i,
    input  logic [ProtW-1:0] pprot_i,
    output logic [WordW-1:0] prdata_o,
    output logic             pready_o,
    output logic             pslverr_o,

    output logic irq_o,

    // Toward the core
    output sbq_pkg::xcfg_t                       xcfg_o,
    output logic           [Cfg.NUM_ENGINES-1:0] eng_en_o,
    output logic           [Cfg.NUM_ENGINES-1:0] retire_o,

    // From the core
    input logic [Cfg.NUM_ENGINES-1:0] eng_retired_i,
    input logic [Cfg.NUM_ENGINES-1:0] eng_ready_i,
    input logic [LiveW-1:0] live_i,
    input logic [StatusW-1:0] status_set_i,
    input logic [NumCounters-1:0] count_i,
    input logic last_err_valid_i,
    input logic [LastErrW-1:0] last_err_i,

    // Weight table
    output wt_req_t                                       wt_req_o,
    input  logic                                          wt_refuse_i,
    output logic                                          wt_read_start_o,
    output logic                                          wt_take_o,
    output logic                                          wt_end_o,
    input  logic                                          wt_rvalid_i,
    input  logic    [   WordW-1:0]                        wt_rdata_i,
    input  logic    [ LoadedW-1:0]                        wt_loaded_i,
    input  logic    [NumBanks-1:0][sbq_pkg::WtCountW-1:0] wt_count_i,
    // a round 0 latches the bank that WT_ADDR names, in this cycle
    input  logic                                          wt_latched_i
);

  // ===========================================================================
  // Map
  // ===========================================================================

  localparam int unsigned NumEngines = Cfg.NUM_ENGINES;

  localparam logic [AddrW-1:0] AddrId = 12'h000;
  localparam logic [AddrW-1:0] AddrBuild = 12'h004;
  localparam logic [AddrW-1:0] AddrDist = 12'h008;
  localparam logic [AddrW-1:0] AddrWindow = 12'h00C;
  localparam logic [AddrW-1:0] AddrLatency = 12'h010;
  localparam logic [AddrW-1:0] AddrBudget = 12'h014;
  localparam logic [AddrW-1:0] AddrWeight = 12'h018;
  localparam logic [AddrW-1:0] AddrBasis = 12'h01C;
  localparam logic [AddrW-1:0] AddrEngEn = 12'h020;
  localparam logic [AddrW-1:0] AddrEngRetire = 12'h024;
  localparam logic [AddrW-1:0] AddrEngRetired = 12'h028;
  localparam logic [AddrW-1:0] AddrEngReady = 12'h02C;
  localparam logic [AddrW-1:0] AddrStatus = 12'h030;
  localparam logic [AddrW-1:0] AddrIrqEn = 12'h034;
  localparam logic [AddrW-1:0] AddrLive = 12'h038;
  localparam logic [AddrW-1:0] AddrCntClear = 12'h03C;
  localparam logic [AddrW-1:0] AddrCntFirst = 12'h040;
  localparam logic [AddrW-1:0] AddrLastErr = 12'h070;
  localparam logic [AddrW-1:0] AddrGraph = 12'h074;
  localparam logic [AddrW-1:0] AddrWeightBank = 12'h078;
  localparam logic [AddrW-1:0] AddrWtAddr = 12'h07C;
  localparam logic [AddrW-1:0] AddrWtData = 12'h080;
  localparam logic [AddrW-1:0] AddrWtState = 12'h084;
  localparam logic [AddrW-1:0] AddrFlags = 12'h088;

  localparam logic [WordW-1:0] IdValue = 32'h5342_5101;

  // Reset values
  localparam int unsigned DistDefault = 11;
  localparam int unsigned DistReset = (Cfg.D_MAX < DistDefault) ? Cfg.D_MAX : DistDefault;
  localparam int unsigned LatencyReset = 10_560;
  localparam int unsigned BudgetReset = 5_000;
  localparam int unsigned WeightReset = 2;

  localparam sbq_pkg::xcfg_t XcfgReset = '{
      flags: 1'b0,
      graph: sbq_pkg::GraphPhen,
      weight_bank: 1'b0,
      d: sbq_pkg::DistW'(DistReset),
      c: sbq_pkg::DistW'(DistReset),
      u: sbq_pkg::DistW'(DistReset),
      w_space: sbq_pkg::WeightW'(WeightReset),
      w_time: sbq_pkg::WeightW'(WeightReset),
      latency: sbq_pkg::LatencyW'(LatencyReset),
      budget: sbq_pkg::BudgetW'(BudgetReset),
      init_basis: sbq_pkg::BasisX,
      readout_basis: sbq_pkg::BasisX
  };

  // ===========================================================================
  // Register layouts
  // ===========================================================================

  typedef struct packed {
    logic [7:0] reserved2;
    logic [7:0] r_max;
    logic [3:0] reserved1;
    logic [3:0] num_engines;
    logic [2:0] reserved0;
    logic [4:0] d_max;
  } build_reg_t;

  typedef struct packed {
    logic [18:0]               reserved1;
    logic [sbq_pkg::DistW-1:0] u;
    logic [2:0]                reserved0;
    logic [sbq_pkg::DistW-1:0] c;
  } window_reg_t;

  typedef struct packed {
    logic [19:0]                 reserved1;
    logic [sbq_pkg::WeightW-1:0] w_time;
    logic [3:0]                  reserved0;
    logic [sbq_pkg::WeightW-1:0] w_space;
  } weight_reg_t;

  typedef struct packed {
    logic [29:0]     reserved;
    sbq_pkg::basis_e readout_basis;
    sbq_pkg::basis_e init_basis;
  } basis_reg_t;

  typedef struct packed {
    logic [20:0]                 reserved;
    sbq_pkg::basis_e             basis;
    logic                        bank;
    logic [sbq_pkg::WtSlotW-1:0] slot;
    logic                        half;
  } wt_addr_reg_t;

  typedef struct packed {
    logic [15:0]                  reserved1;
    logic [sbq_pkg::WtCountW-1:0] count1;
    logic [sbq_pkg::WtCountW-1:0] count0;
    logic [3:0]                   reserved0;
    logic [LoadedW-1:0]           loaded;
  } wt_state_reg_t;

  localparam int unsigned LastErrValidBit = 3;
  localparam int unsigned Slots = Cfg.VPL;

  // ===========================================================================
  // Access decode
  // ===========================================================================

  logic             access;
  logic             write;
  logic [WordW-1:0] byte_mask;
  // Only the low bytes carry retire, clear and status bits.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WordW-1:0] write_bits;
  /* verilator lint_on UNUSEDSIGNAL */

  // Ready is low through the fence and the internal reset, both driven from
  // flops of the reset controller, so a transfer waits through the whole
  // fence and completes in the first cycle after it. It is also low while a
  // weight table read waits for its word.
  logic             table_busy_q;

  assign pready_o = rst_ni & ~fence_i & ~table_busy_q;

  assign access   = psel_i & penable_i & pready_o;
  assign write    = access & pwrite_i;

  always_comb begin
    for (int unsigned i = 0; i < StrbW; i++) begin
      byte_mask[8*i+:8] = {8{pstrb_i[i]}};
    end
  end

  assign write_bits = pwdata_i & byte_mask;

  // ===========================================================================
  // Register state
  // ===========================================================================

  sbq_pkg::xcfg_t                              xcfg_q;
  logic           [ NumEngines-1:0]            eng_en_q;
  logic           [ NumEngines-1:0]            retire_q;
  logic           [    StatusW-1:0]            status_q;
  logic           [    StatusW-1:0]            irq_en_q;
  logic           [NumCounters-1:0][WordW-1:0] count_q;
  logic           [   LastErrW-1:0]            last_err_q;
  logic                                        irq_q;

  // ===========================================================================
  // Read images
  // ===========================================================================

  build_reg_t                                  build_image;
  window_reg_t                                 window_image;
  weight_reg_t                                 weight_image;
  basis_reg_t                                  basis_image;
  wt_addr_reg_t                                wt_addr_q;
  wt_state_reg_t                               wt_state_image;

  always_comb begin
    build_image               = '0;
    build_image.d_max         = 5'(Cfg.D_MAX);
    build_image.num_engines   = 4'(Cfg.NUM_ENGINES);
    build_image.r_max         = 8'(Cfg.R_MAX);

    window_image              = '0;
    window_image.c            = xcfg_q.c;
    window_image.u            = xcfg_q.u;

    weight_image              = '0;
    weight_image.w_space      = xcfg_q.w_space;
    weight_image.w_time       = xcfg_q.w_time;

    basis_image               = '0;
    basis_image.init_basis    = xcfg_q.init_basis;
    basis_image.readout_basis = xcfg_q.readout_basis;

    wt_state_image            = '0;
    wt_state_image.loaded     = wt_loaded_i;
    wt_state_image.count0     = wt_count_i[0];
    wt_state_image.count1     = wt_count_i[1];
  end

  // ===========================================================================
  // Read mux
  // ===========================================================================

  logic [WordW-1:0] read_word;
  logic             mapped;

  always_comb begin
    read_word = '0;
    mapped    = 1'b1;
    unique case (paddr_i)
      AddrId:         read_word = IdValue;
      AddrBuild:      read_word = build_image;
      AddrDist:       read_word = WordW'(xcfg_q.d);
      AddrWindow:     read_word = window_image;
      AddrLatency:    read_word = WordW'(xcfg_q.latency);
      AddrBudget:     read_word = WordW'(xcfg_q.budget);
      AddrWeight:     read_word = weight_image;
      AddrBasis:      read_word = basis_image;
      AddrEngEn:      read_word = WordW'(eng_en_q);
      AddrEngRetire:  read_word = '0;
      AddrEngRetired: read_word = WordW'(eng_retired_i);
      AddrEngReady:   read_word = WordW'(eng_ready_i);
      AddrStatus:     read_word = WordW'(status_q);
      AddrIrqEn:      read_word = WordW'(irq_en_q);
      AddrLive:       read_word = WordW'(live_i);
      AddrCntClear:   read_word = '0;
      AddrLastErr:    read_word = WordW'(last_err_q);
      AddrGraph:      read_word = WordW'(xcfg_q.graph);
      AddrWeightBank: read_word = WordW'(xcfg_q.weight_bank);
      AddrWtAddr:     read_word = wt_addr_q;
      AddrWtData:     read_word = '0;
      AddrWtState:    read_word = wt_state_image;
      AddrFlags:      read_word = WordW'(xcfg_q.flags);
      default: begin
        mapped = 1'b0;
        for (int unsigned n = 0; n < NumCounters; n++) begin
          if (paddr_i == AddrCntFirst + AddrW'(4 * n)) begin
            read_word = count_q[n];
            mapped    = 1'b1;
          end
        end
      end
    endcase
  end

  // ===========================================================================
  // Read and error capture
  // ===========================================================================

  // The read word and the error are loaded in the setup phase and in every
  // access cycle held by the fence, and the ports are driven from them. Both
  // load in every cycle outside the internal reset, so a transfer held
  // through the reset picks up the reset values of its register in the last
  // cycle of the fence.
  //
  // A retirement can act only while the core is open, and the core pin can
  // fall at any time. An ENG_RETIRE write whose last captured cycle finds the
  // core closed therefore completes with an error and requests nothing.
  //
  // A weight table read is judged in its setup phase and then waits for its
  // word with capture off, so the word taken from the table is kept.
  //
  // A table write is refused once more in the cycle in which it completes
  // when a round 0 latches its bank then, because that latch comes from
  // flops of ingest one cycle after the setup phase could see it.
  logic             capture;
  logic             retire_refused;
  logic             table_data;
  logic             table_refused;
  logic             error_now;
  logic [WordW-1:0] read_q;
  logic             error_q;
  logic             table_write_q;
  logic             latch_refused;

  assign capture        = psel_i & ~(penable_i & pready_o) & ~table_busy_q;
  assign retire_refused = pwrite_i && (paddr_i == AddrEngRetire) && !core_open_i;
  assign table_data     = paddr_i == AddrWtData;
  assign table_refused  = table_data && wt_refuse_i;
  assign error_now      = ~mapped | retire_refused | table_refused;

  // read word, data only
  always_ff @(posedge clk_i) begin
    if (capture && !pwrite_i) read_q <= read_word;
    else if (wt_rvalid_i) read_q <= wt_rdata_i;
    else read_q <= '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q       <= 1'b0;
      table_write_q <= 1'b0;
    end else begin
      error_q       <= capture & error_now;
      table_write_q <= capture & pwrite_i & table_data;
    end
  end

  assign latch_refused = table_write_q & wt_latched_i;

  assign prdata_o      = read_q;
  assign pslverr_o     = (error_q | latch_refused) & pready_o;

  // ===========================================================================
  // Write decode
  // ===========================================================================

  function automatic logic [WordW-1:0] merge_bytes(
      logic [WordW-1:0] old_word, logic [WordW-1:0] new_word, logic [WordW-1:0] mask);
    return (old_word & ~mask) | (new_word & mask);
  endfunction

  // Reserved bits of a merged write word are not stored.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [WordW-1:0] dist_word;
  logic        [WordW-1:0] latency_word;
  logic        [WordW-1:0] budget_word;
  logic        [WordW-1:0] eng_en_word;
  logic        [WordW-1:0] irq_en_word;
  logic        [WordW-1:0] graph_word;
  logic        [WordW-1:0] weight_bank_word;
  logic        [WordW-1:0] flags_word;
  window_reg_t             window_word;
  weight_reg_t             weight_word;
  basis_reg_t              basis_word;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    dist_word    = merge_bytes(WordW'(xcfg_q.d), pwdata_i, byte_mask);
    window_word  = merge_bytes(window_image, pwdata_i, byte_mask);
    latency_word = merge_bytes(WordW'(xcfg_q.latency), pwdata_i, byte_mask);
    budget_word  = merge_bytes(WordW'(xcfg_q.budget), pwdata_i, byte_mask);
    weight_word  = merge_bytes(weight_image, pwdata_i, byte_mask);
    basis_word   = merge_bytes(basis_image, pwdata_i, byte_mask);
    eng_en_word  = merge_bytes(WordW'(eng_en_q), pwdata_i, byte_mask);
    irq_en_word  = merge_bytes(WordW'(irq_en_q), pwdata_i, byte_mask);
    graph_word   = merge_bytes(WordW'(xcfg_q.graph), pwdata_i, byte_mask);
    weight_bank_word = merge_bytes(WordW'(xcfg_q.weight_bank), pwdata_i, byte_mask);
    flags_word = merge_bytes(WordW'(xcfg_q.flags), pwdata_i, byte_mask);
  end

  // ===========================================================================
  // Configuration shadow
  // ===========================================================================

  sbq_pkg::xcfg_t xcfg_d;

  always_comb begin
    xcfg_d = xcfg_q;
    if (write) begin
      unique case (paddr_i)
        AddrDist: xcfg_d.d = dist_word[sbq_pkg::DistW-1:0];
        AddrWindow: begin
          xcfg_d.c = window_word.c;
          xcfg_d.u = window_word.u;
        end
        AddrLatency: xcfg_d.latency = latency_word[sbq_pkg::LatencyW-1:0];
        AddrBudget: xcfg_d.budget = budget_word[sbq_pkg::BudgetW-1:0];
        AddrWeight: begin
          xcfg_d.w_space = weight_word.w_space;
          xcfg_d.w_time  = weight_word.w_time;
        end
        AddrBasis: begin
          xcfg_d.init_basis    = basis_word.init_basis;
          xcfg_d.readout_basis = basis_word.readout_basis;
        end
        AddrGraph: xcfg_d.graph = sbq_pkg::graph_e'(graph_word[0]);
        AddrWeightBank: xcfg_d.weight_bank = weight_bank_word[0];
        AddrFlags: xcfg_d.flags = flags_word[0];
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xcfg_q <= XcfgReset;
    end else begin
      xcfg_q <= xcfg_d;
    end
  end

  assign xcfg_o = xcfg_q;

  // ===========================================================================
  // Engine enable and retire
  // ===========================================================================

  logic retire_write;

  // the refusal and the request come from the same flop
  assign retire_write = write && (paddr_i == AddrEngRetire) && !error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eng_en_q <= '1;
      retire_q <= '0;
    end else begin
      if (write && (paddr_i == AddrEngEn)) begin
        eng_en_q <= eng_en_word[NumEngines-1:0];
      end
      retire_q <= retire_write ? write_bits[NumEngines-1:0] : '0;
    end
  end

  assign eng_en_o = eng_en_q;
  assign retire_o = retire_q;

  // ===========================================================================
  // Status and interrupt
  // ===========================================================================

  logic [StatusW-1:0] status_clear;
  logic [StatusW-1:0] status_d;
  logic [StatusW-1:0] irq_en_d;

  // a set in the cycle of the clear wins
  assign status_clear = (write && (paddr_i == AddrStatus)) ? write_bits[StatusW-1:0] : '0;
  assign status_d = (status_q & ~status_clear) | status_set_i;
  assign irq_en_d = (write && (paddr_i == AddrIrqEn)) ? irq_en_word[StatusW-1:0] : irq_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
      irq_en_q <= '0;
      irq_q    <= 1'b0;
    end else begin
      status_q <= status_d;
      irq_en_q <= irq_en_d;
      irq_q    <= |(status_d & irq_en_d);
    end
  end

  assign irq_o = irq_q;

  // ===========================================================================
  // Event counters
  // ===========================================================================

  logic [NumCounters-1:0] count_clear;

  assign count_clear = (write && (paddr_i == AddrCntClear)) ? write_bits[NumCounters-1:0] : '0;

  // a clear in the cycle of an event leaves the counter at 1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int unsigned n = 0; n < NumCounters; n++) begin
        if (count_clear[n]) begin
          count_q[n] <= WordW'(count_i[n]);
        end else begin
          count_q[n] <= count_q[n] + WordW'(count_i[n]);
        end
      end
    end
  end

  // ===========================================================================
  // Last error
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_err_q <= '0;
    end else if (last_err_valid_i) begin
      last_err_q                  <= last_err_i;
      last_err_q[LastErrValidBit] <= 1'b1;
    end
  end

  // ===========================================================================
  // Weight table access
  // ===========================================================================

  // In a capture cycle the enable is high only while the fence holds the
  // access phase, which refuses the access.
  always_comb begin
    wt_req_o             = '0;
    wt_req_o.write       = pwrite_i;
    wt_req_o.held        = penable_i;
    wt_req_o.strobe_full = &pstrb_i;
    wt_req_o.basis       = wt_addr_q.basis;
    wt_req_o.bank        = wt_addr_q.bank;
    wt_req_o.slot        = wt_addr_q.slot;
    wt_req_o.half        = wt_addr_q.half;
    wt_req_o.data        = pwdata_i;
  end

  logic table_start;
  logic table_end;
  logic table_take;
  logic addr_write;

  assign table_start = psel_i && !penable_i && table_data && !pwrite_i && !wt_refuse_i &&
      !table_busy_q;
  assign table_end = access && (table_data || (pwrite_i && (paddr_i == AddrWtAddr)));
  assign table_take = access && table_data && !error_q && !latch_refused;
  assign addr_write = write && (paddr_i == AddrWtAddr);

  assign wt_read_start_o = table_start;
  assign wt_end_o = table_end;
  assign wt_take_o = table_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) table_busy_q <= 1'b0;
    else table_busy_q <= (table_busy_q && !wt_rvalid_i) || table_start;
  end

  // Address auto-increment: half, then slot with wrap, then bank, then basis
  // reserved bits of the written word are not stored
  /* verilator lint_off UNUSEDSIGNAL */
  wt_addr_reg_t wt_addr_word;
  /* verilator lint_on UNUSEDSIGNAL */
  wt_addr_reg_t wt_addr_next;
  logic         slot_last;

  assign wt_addr_word = merge_bytes(wt_addr_q, pwdata_i, byte_mask);
  assign slot_last    = wt_addr_q.slot == sbq_pkg::WtSlotW'(Slots - 1);

  always_comb begin
    wt_addr_next      = wt_addr_q;
    wt_addr_next.half = !wt_addr_q.half;
    if (wt_addr_q.half) begin
      wt_addr_next.slot = slot_last ? '0 : wt_addr_q.slot + 1'b1;
      if (slot_last) begin
        wt_addr_next.bank = !wt_addr_q.bank;
        if (wt_addr_q.bank) begin
          wt_addr_next.basis = sbq_pkg::basis_e'(!wt_addr_q.basis);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wt_addr_q <= '0;
    end else if (addr_write) begin
      wt_addr_q       <= '0;
      wt_addr_q.basis <= wt_addr_word.basis;
      wt_addr_q.bank  <= wt_addr_word.bank;
      wt_addr_q.slot  <= wt_addr_word.slot;
      wt_addr_q.half  <= wt_addr_word.half;
    end else if (table_take) begin
      wt_addr_q <= wt_addr_next;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS

  // The simulator starts every variable, port copies included, at a random
  // value, which can make a clock edge at time zero before any input is
  // driven. The checks therefore wait for the first reset.
  logic checks_on;

  initial checks_on = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      checks_on <= 1'b1;
    end
  end

  // verilog_format: off
  // APB protocol
  a_enable_with_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on || !pin_rst_ni)
      penable_i |-> psel_i);

  a_access_after_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on || !pin_rst_ni)
      psel_i && penable_i |-> $past(psel_i) && (!$past(penable_i) || !$past(pready_o)));

  a_setup_then_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on || !pin_rst_ni)
      psel_i && !penable_i |=> psel_i && penable_i);

  a_stable_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on || !pin_rst_ni)
      psel_i && (!penable_i || !pready_o) |=>
      $stable(paddr_i) && $stable(pwrite_i) && $stable(pprot_i) &&
      (!pwrite_i || ($stable(pwdata_i) && $stable(pstrb_i))));

  // Zero wait states outside the fence, except for a weight table read
  a_ready_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni || fence_i || !checks_on)
      psel_i && penable_i && !table_busy_q |-> pready_o);

  a_busy_table_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on || !pin_rst_ni)
      table_busy_q |-> psel_i && penable_i && !pwrite_i && table_data);

  a_no_ready_in_reset :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      !rst_ni |-> !pready_o);

  a_no_ready_in_fence :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      fence_i |-> !pready_o);

  a_read_data_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      psel_i && penable_i && !pwrite_i |-> !$isunknown(prdata_o));

  // Read word and error of the cycle before completion, or the word of the
  // weight table
  a_read_data_captured :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      psel_i && penable_i && !pwrite_i && !table_data |-> prdata_o == $past(read_word));

  a_table_data_captured :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      psel_i && penable_i && !pwrite_i && table_data && pready_o |->
      prdata_o == ($past(capture) ? $past(read_word) : $past(wt_rdata_i)));

  a_error_captured :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      psel_i && penable_i && pready_o |->
      pslverr_o == ($past(capture && error_now) || latch_refused));

  // The table word comes in the cycle before a waiting read completes,
  // unless the master abandoned the read as its reset pin fell.
  a_table_read_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on || !pin_rst_ni)
      table_busy_q && wt_rvalid_i |=> fence_i || (psel_i && penable_i && pready_o));

  // A master drops a transfer when its reset pin falls, which can leave the
  // setup phase's word and error on the ports for one cycle.
  a_read_data_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on || !pin_rst_ni)
      !(psel_i && penable_i && !pwrite_i) |-> prdata_o == '0);

  a_error_idle :
  assert property (@(posedge clk_i) disable iff (!checks_on || !pin_rst_ni)
      !(psel_i && penable_i && pready_o) |-> !pslverr_o);

  // Interrupt tracks its sources
  a_irq_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      irq_o == |(status_q & irq_en_q));

  // Retire pulses only after a write
  a_retire_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      |retire_o |-> $past(retire_write));

  // A retirement write is refused exactly when the core was closed, and
  // otherwise requested in the next cycle
  a_retire_error_when_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      write && paddr_i == AddrEngRetire |-> pslverr_o == $past(!core_open_i));

  a_retire_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      write && paddr_i == AddrEngRetire && pslverr_o |=> retire_o == '0);

  a_retire_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      write && paddr_i == AddrEngRetire && !pslverr_o |=>
      retire_o == $past(write_bits[NumEngines-1:0]));
  // verilog_format: on

`endif

endmodule
