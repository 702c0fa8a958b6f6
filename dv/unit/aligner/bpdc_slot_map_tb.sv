// =============================================================================
// bpdc_slot_map_tb.sv : slot mapping against an integer model
// =============================================================================

module bpdc_slot_map_tb;
  import bpdc_pkg::*;

  localparam int unsigned NumRates = 6;
  localparam int unsigned Rates[NumRates] = '{10, 25, 50, 60, 120, 240};
  localparam int unsigned NumBases = 2;
  localparam longint unsigned Bases[NumBases] = '{1_000_000_000, 1_000_000};
  localparam int unsigned RandomPerCase = 600;
  localparam int unsigned TagW = 16;
  localparam int unsigned WatchdogCycles = 400000;

  int unsigned passed;
  int unsigned failed;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ===========================================================================
  // Device under test
  // ===========================================================================

  bpdc_cfg_slot_t             cfg;
  logic                       cfg_ready;
  logic                       in_valid;
  logic           [ SecW-1:0] in_sec;
  logic           [  NsW-1:0] in_ns;
  logic           [ TagW-1:0] in_tag;
  logic                       out_valid;
  logic           [ TagW-1:0] out_tag;
  logic           [ SecW-1:0] out_sec;
  logic           [  NsW-1:0] out_ns;
  logic           [FracW-1:0] out_frac;
  logic           [     15:0] out_number;
  logic           [      7:0] out_j;
  logic           [  NsW-1:0] out_base_ns;
  logic           [     61:0] out_offset;
  logic                       out_offnom;

  bpdc_slot_map #(
      .TAG_W(TagW)
  ) u_dut (
      .clk_i        (clk),
      .rst_n_i      (rst_n),
      .cfg_slot_i   (cfg),
      .cfg_ready_o  (cfg_ready),
      .in_valid_i   (in_valid),
      .in_sec_i     (in_sec),
      .in_ns_i      (in_ns),
      .in_tag_i     (in_tag),
      .out_valid_o  (out_valid),
      .out_tag_o    (out_tag),
      .out_sec_o    (out_sec),
      .out_ns_o     (out_ns),
      .out_frac_o   (out_frac),
      .out_number_o (out_number),
      .out_j_o      (out_j),
      .out_base_ns_o(out_base_ns),
      .out_offset_o (out_offset),
      .out_offnom_o (out_offnom)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  typedef struct {
    longint unsigned sec;
    longint unsigned ns;
    longint unsigned slot_sec;
    longint unsigned slot_ns;
    longint unsigned slot_frac;
    longint unsigned number;
    longint unsigned j;
    longint unsigned base_ns;
    bit              offnom;
  } query_t;

  query_t queries[$];

  // Register values as software computes them
  task automatic set_registers(input longint unsigned base, input longint unsigned rate,
                               input longint unsigned tolerance);
    longint unsigned remainder;
    cfg             = '0;
    cfg.rate        = 8'(rate);
    cfg.base_ns     = NsW'(base);
    cfg.recip       = 32'((64'd1 << 44) / base);
    cfg.period_ns   = NsW'(base / rate);
    remainder       = base % rate;
    cfg.period_frac = 32'(((remainder << 32) + rate - 1) / rate);
    cfg.offnom_ns   = NsW'(tolerance);
  endtask

  function automatic query_t model(input longint unsigned sec, input longint unsigned ns);
    query_t          q;
    longint unsigned base;
    longint unsigned rate;
    longint unsigned per_second;
    longint unsigned in_second;
    longint unsigned base_index;
    longint unsigned slot;
    longint unsigned exact_ns;
    longint unsigned fine;
    longint signed   distance;
    longint signed   tolerance;
    base       = longint'(cfg.base_ns);
    rate       = longint'(cfg.rate);
    per_second = (64'd1_000_000_000 / base) * rate;
    in_second  = (2 * ns * rate + base) / (2 * base);
    q.sec      = sec;
    q.ns       = ns;
    q.slot_sec = sec;
    if (in_second == per_second) begin
      in_second  = 0;
      q.slot_sec = sec + 1;
    end
    base_index  = in_second / rate;
    slot        = in_second % rate;
    exact_ns    = (slot * base) / rate;
    fine        = slot * longint'(cfg.period_frac);
    q.slot_ns   = base_index * base + slot * longint'(cfg.period_ns) + (fine >> 32);
    q.slot_frac = fine & 64'hFFFF_FFFF;
    if (q.slot_ns != base_index * base + exact_ns) begin
      $error("model: rounded period drifts at slot %0d", slot);
    end
    q.number  = (q.slot_sec * per_second + in_second) & 64'hFFFF;
    q.j       = slot;
    q.base_ns = base_index * base;
    distance  = ((longint'(ns) - longint'(q.slot_ns)) <<< 32) - longint'(q.slot_frac);
    if (q.slot_sec != sec) begin
      distance = ((longint'(ns) - 64'sd1_000_000_000 - longint'(q.slot_ns)) <<< 32)
               - longint'(q.slot_frac);
    end
    tolerance = longint'(cfg.offnom_ns) <<< 32;
    q.offnom  = (distance > tolerance) || (distance < -tolerance);
    return q;
  endfunction

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int unsigned issued;

  task automatic send(input longint unsigned sec, input longint unsigned ns);
    query_t q;
    q = model(sec, ns);
    queries.push_back(q);
    @(negedge clk);
    in_valid = 1'b1;
    in_sec   = SecW'(sec);
    in_ns    = NsW'(ns);
    in_tag   = TagW'(issued);
    issued++;
  endtask

  task automatic run_case(input longint unsigned base, input longint unsigned rate);
    longint unsigned sec;
    longint unsigned slot_ns;
    longint unsigned tol;
    longint unsigned period;
    query_t          on_slot;
    tol = 1000 + 64'($urandom_range(0, 5000));
    if (base < 64'd10_000_000) begin
      tol = 64'($urandom_range(5, 200));
    end
    @(negedge clk);
    set_registers(base, rate, tol);
    @(posedge clk);
    while (!cfg_ready) @(posedge clk);
    period = base / rate;
    sec    = 64'h0000_7000_0000 + 64'($urandom_range(0, 1000));

    // Random times
    for (int i = 0; i < RandomPerCase; i++) begin
      send(sec + 64'($urandom_range(0, 3)), 64'($urandom_range(0, 999_999_999)));
    end

    // Boundaries of every slot of two base periods
    for (longint unsigned b = 0; b < 2; b++) begin
      for (longint unsigned j = 0; j <= rate; j++) begin
        slot_ns = b * base + (j * base) / rate;
        if (slot_ns >= 64'd1_000_000_000) begin
          continue;
        end
        send(sec, slot_ns);
        if (slot_ns > 0) send(sec, slot_ns - 1);
        if (slot_ns < 64'd999_999_999) send(sec, slot_ns + 1);
        // Half-way to the next slot, and either side of it
        slot_ns = b * base + ((2 * j + 1) * base) / (2 * rate);
        if (slot_ns < 64'd999_999_999) begin
          send(sec, slot_ns);
          send(sec, slot_ns + 1);
          if (slot_ns > 0) send(sec, slot_ns - 1);
        end
      end
      if ((b + 1) * base <= 64'd1_000_000_000) send(sec, (b + 1) * base - 1);
    end
    send(sec, 64'd999_999_999);
    send(sec, 64'd0);

    // Off-nominal tolerance edges
    for (int i = 0; i < 40; i++) begin
      on_slot = model(sec, 64'($urandom_range(0, 999_999_999)));
      if (on_slot.slot_sec != sec) continue;
      for (longint signed d = -1; d <= 1; d++) begin
        if (on_slot.slot_ns + tol + 1 < 64'd1_000_000_000) begin
          send(sec, 64'(longint'(on_slot.slot_ns + tol) + d));
        end
        if (on_slot.slot_ns >= tol + 1) begin
          send(sec, 64'(longint'(on_slot.slot_ns - tol) + d));
        end
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (40) @(posedge clk);
  endtask

  // ===========================================================================
  // Checker
  // ===========================================================================

  int unsigned received;

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      query_t q;
      if (queries.size() == 0) begin
        check(1'b0, "output with no query");
      end else begin
        q = queries.pop_front();
        check(out_tag == TagW'(received), $sformatf("tag %0d, want %0d", out_tag, received));
        check(
            out_sec == SecW'(q.slot_sec) && out_ns == NsW'(q.slot_ns)
              && out_frac == FracW'(q.slot_frac),
            $sformatf(
            "R %0d L %0d T %0d.%09d: slot %0d.%09d+%08h, want %0d.%09d+%08h",
            cfg.rate,
            cfg.base_ns,
            q.sec,
            q.ns,
            out_sec,
            out_ns,
            out_frac,
            q.slot_sec,
            q.slot_ns,
            q.slot_frac
            ));
        check(out_number == 16'(q.number) && out_j == 8'(q.j) && out_base_ns == NsW'(q.base_ns),
              $sformatf(
              "R %0d L %0d T %0d.%09d: number %0d j %0d base %0d, want %0d %0d %0d",
              cfg.rate,
              cfg.base_ns,
              q.sec,
              q.ns,
              out_number,
              out_j,
              out_base_ns,
              q.number,
              q.j,
              q.base_ns
              ));
        check(out_offnom == q.offnom, $sformatf(
              "R %0d L %0d T %0d.%09d tol %0d: offnom %0b, want %0b",
              cfg.rate,
              cfg.base_ns,
              q.sec,
              q.ns,
              cfg.offnom_ns,
              out_offnom,
              q.offnom
              ));
      end
      received++;
    end
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("watchdog expired");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

  initial begin
    passed   = 0;
    failed   = 0;
    issued   = 0;
    received = 0;
    in_valid = 1'b0;
    in_sec   = '0;
    in_ns    = '0;
    in_tag   = '0;
    cfg      = '0;
    rst_n    = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    for (int b = 0; b < NumBases; b++) begin
      for (int r = 0; r < NumRates; r++) begin
        run_case(Bases[b], 64'(Rates[r]));
      end
    end
    // A base length that is not a power of ten
    run_case(64'd8_000_000, 64'd60);
    check(queries.size() == 0, "queries left over");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "failures");
    $finish;
  end

endmodule
