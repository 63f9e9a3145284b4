// Random run of the ingress proof harness with its bound checker.
module bnl_ingress_bound_tb;
  import bnl_pkg::*;

`ifndef BNL_TAKE_PERIOD
  `define BNL_TAKE_PERIOD 10
`endif
`ifndef BNL_TAKE_LIMIT
  `define BNL_TAKE_LIMIT 20
`endif
`ifndef BNL_GAP_CYCLES
  `define BNL_GAP_CYCLES 2
`endif
  localparam int TakePeriod = `BNL_TAKE_PERIOD;
  localparam int TakeLimit = `BNL_TAKE_LIMIT;
  localparam int GapCycles = `BNL_GAP_CYCLES;
  localparam int FillBound = 8;
  localparam int Cycles = 200_000;

  logic                    clk;
  logic                    rst;
  logic     [NumXgmii-1:0] port_write;
  logic                    host_valid;
  rx_word_t                host_word;
  logic                    sup_valid;
  rx_word_t                sup_word;
  logic                    parse_drop;
  logic                    record_take;

  bnl_ingress_bound_formal #(
      .TakePeriod(TakePeriod),
      .TakeLimit (TakeLimit),
      .FillBound (FillBound),
      .GapCycles (GapCycles)
  ) dut (
      .clk        (clk),
      .rst        (rst),
      .port_write (port_write),
      .host_valid (host_valid),
      .host_word  (host_word),
      .sup_valid  (sup_valid),
      .sup_word   (sup_word),
      .parse_drop (parse_drop),
      .record_take(record_take)
  );

  bnl_ingress_bound_checker #(
      .FillBound(FillBound),
      .FillW    (5),
      .TakeLimit(TakeLimit),
      .TakeW    ($clog2(TakeLimit + 1))
  ) u_checker (
      .clk         (clk),
      .rst         (rst),
      .port_write  (port_write),
      .port_pop    (dut.port_pop),
      .fill        (dut.fill),
      .records_high(dut.records_high),
      .host_grant  (dut.u_arb.host_grant),
      .record_count(dut.record_count),
      .record_late (dut.record_late),
      .record_take (record_take),
      .host_queued (dut.host_queued),
      .host_pending(dut.host_pending)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // STIMULUS
  // Ports write whenever their credit allows, the host offers one-line frames
  // back to back, and the pipeline takes a record as late as the harness lets it.
  int take_percent;
  int peak_fill;
  longint host_words;
  longint port_words;
  longint records;

  always @(negedge clk) begin
    for (int p = 0; p < NumXgmii; p++) begin
      port_write[p] = !rst && int'(dut.credit[p]) >= 11 * (GapCycles + 1) &&
          ($urandom_range(99) < 95);
    end
    host_valid = ($urandom_range(99) < 97);
    host_word = '0;
    host_word.first = ($urandom_range(2) == 0);
    host_word.last = ($urandom_range(2) == 0);
    host_word.bytes = BytesW'(DataBytes);
    host_word.error = ($urandom_range(99) == 0);
    sup_valid = ($urandom_range(99) < 3);
    sup_word = host_word;
    parse_drop = ($urandom_range(99) == 0);
    record_take = ($urandom_range(99) < take_percent) ||
        (dut.record_count != '0 && int'(dut.record_late) >= TakeLimit - 1);
  end

  always @(posedge clk) begin
    if (!rst) begin
      for (int p = 0; p < NumXgmii; p++) begin
        if (int'(dut.fill[p]) > peak_fill) peak_fill = int'(dut.fill[p]);
        if (dut.port_pop[p]) port_words++;
      end
      if (dut.u_arb.host_grant) host_words++;
      if (dut.record_pop) records++;
    end
  end

  initial begin
    take_percent = 4;
    peak_fill = 0;
    host_words = 0;
    port_words = 0;
    records = 0;
    void'($value$plusargs("take_percent=%d", take_percent));
    rst = 1'b1;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    repeat (Cycles) @(posedge clk);
    $display("BNL_MEASURE ingress_bound_peak_fill_words=%0d", peak_fill);
    $display("BNL_MEASURE ingress_bound_records_per_100_cycles=%0.2f",
             100.0 * real'(records) / real'(Cycles));
    $display("BNL_MEASURE ingress_bound_host_words_per_100_cycles=%0.2f",
             100.0 * real'(host_words) / real'(Cycles));
    if (port_words == 0 || host_words == 0) $error("a source was never served");
    else $display("BNL_TEST_PASS");
    $finish;
  end

endmodule
