// Unit testbench of the port time references: three ports, the timestamp unit and the ingress time.
// Models keep their own state in variables updated in order within one edge.
/* verilator lint_off BLKSEQ */
// Counters and queues start at their declared values and are updated in place.
/* verilator lint_off PROCASSINIT */
// The start queue is filled by every port and emptied by the feed.
/* verilator lint_off MULTIDRIVENPROC */
module bnl_tsu_tb;
  timeunit 1ns; timeprecision 1fs;

  import bnl_pkg::*;
  import bnl_mac_tb_pkg::*;

  // CLOCKS
  // The core runs at the period of the default addend and each port a few ppm off
  // nominal, so the port edges sweep every phase of the core clock.
  localparam realtime CorePeriod = 1.7391304;
  localparam realtime PortPeriod[NumXgmii] = '{
      6.4 * (1.0 + 40.0e-6),
      6.4 * (1.0 - 30.0e-6),
      6.4 * (1.0 + 10.0e-6)
  };
  localparam logic [AddendW-1:0] DefaultAddend = 32'h01BD_37A7;
  localparam realtime LaneFour = 3.2;
  localparam longint WatchdogCycles = 400_000;

  // SAMPLING ERROR
  // A port time is known in the core to within half a core cycle either way, and
  // the 16 fraction bits of T add under 0.1 ns.
  localparam real SampleError = CorePeriod / 2.0;
  localparam real TruncationError = 0.1;
  localparam real EventBound = SampleError + TruncationError;

  localparam logic [7:0] Idle = 8'h07;
  localparam logic [7:0] Start = 8'hFB;
  localparam logic [7:0] Terminate = 8'hFD;

  logic clk_core = 1'b0;
  logic rst_core = 1'b1;
  logic [NumXgmii-1:0] port_clk = '0;
  logic [NumXgmii-1:0] port_rst = '1;

  initial forever #(CorePeriod / 2) clk_core = ~clk_core;

  // TIME BASE OF THE TESTBENCH
  // T advances by the addend at every core edge and is taken as linear between
  // edges. Its origin is free, so every check below compares offsets from it.
  longint  core_edges = 0;
  realtime last_core_edge = 0.0;

  always @(posedge clk_core) begin
    core_edges++;
    last_core_edge = $realtime;
    if (core_edges > WatchdogCycles) $fatal(1, "watchdog: test did not finish");
  end

  function automatic real time_now();
    real cycles;
    cycles = real'(core_edges) + ($realtime - last_core_edge) / CorePeriod;
    return cycles * real'(DefaultAddend) / real'(1 << AddendFracW);
  endfunction

  function automatic real ts_ns(ts_t value);
    return real'(value) / 65536.0;
  endfunction

  // CHECKS
  int  errors = 0;
  real offset_min = 1.0e18;
  real offset_max = -1.0e18;
  real residence_error_max = 0.0;
  int  ingress_events = 0;
  int  egress_events = 0;
  int  lane4_in = 0;
  int  lane4_out = 0;

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  function automatic void note_offset(real offset);
    if (offset < offset_min) offset_min = offset;
    if (offset > offset_max) offset_max = offset;
  endfunction

  // TIMESTAMP UNIT AND INGRESS TIME
  bnl_cfg_if cfg ();
  bnl_time_if time_bus ();
  logic [NumXgmii-1:0][PortCycleW-1:0] port_cycle;
  int rx_latency[NumXgmii];

  always_comb begin
    cfg.cfg = '0;
    cfg.cfg.time_addend = DefaultAddend;
    for (int p = 0; p < NumXgmii; p++) cfg.cfg.rx_latency_ns[p] = 16'(rx_latency[p]);
  end

  bnl_tsu u_tsu (
      .clk       (clk_core),
      .rst       (rst_core),
      .cfg       (cfg),
      .port_cycle(port_cycle),
      .time_bus  (time_bus)
  );

  logic                        start = 1'b0;
  logic [     PortW-1:0]       start_port = '0;
  logic [PortCycleW-1:0]       start_cycle = '0;
  logic                        start_lane4 = 1'b0;
  logic [  NumXgmii-1:0][15:0] rx_latency_ns;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  NumXgmii-1:0]       busy_port;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        done;
  logic [     PortW-1:0]       done_port;
  ts_t                         done_time;

  assign rx_latency_ns = cfg.cfg.rx_latency_ns;

  // The phase of T is not specified. For the report, the published count is
  // read once and taken as T at the edge that published it.
  real published_offset = 0.0;

  always @(posedge clk_core) begin
    if (core_edges == 5000) begin
      published_offset = ts_ns(time_bus.now[TsW-1:0]) - (time_now() - CorePeriod);
    end
  end

  bnl_ingress_time u_ingress_time (
      .clk          (clk_core),
      .rst          (rst_core),
      .start        (start),
      .start_port   (start_port),
      .sof_cycle    (start_cycle),
      .sof_lane4    (start_lane4),
      .ref_cycle    (time_bus.ref_cycle),
      .ref_time     (time_bus.ref_time),
      .rx_latency_ns(rx_latency_ns),
      .busy_port    (busy_port),
      .done         (done),
      .done_port    (done_port),
      .done_time    (done_time)
  );

  // SHARED STATE OF THE PORTS
  typedef enum int {
    WIRE_IDLE,
    WIRE_PREAMBLE,
    WIRE_DATA
  } wire_state_e;

  typedef struct {
    int port;
    logic [PortCycleW-1:0] cycle;
    bit lane4;
  } start_t;

  typedef struct {
    int in_port;
    real in_reference;  // T at the ingress reference point, less the latency
    ts_t in_time;  // ingress time given by the design
    int due;  // core edge from which the frame may be offered
  } egress_t;

  typedef struct {
    byte_q_t stored;
    logic [63:0] field;  // correctionField before the box's update
    int corr_offset;
    int in_port;
    real in_reference;
    ts_t in_time;
  } tx_want_t;

  start_t starts[$];
  real rx_reference[NumXgmii][$];  // T at each start sampled on the receive pins
  egress_t egress_due[NumXgmii][$];
  tx_want_t tx_want[NumXgmii][$];
  int rx_frames_sent[NumXgmii] = '{0, 0, 0};
  int tx_frames_seen[NumXgmii] = '{0, 0, 0};
  int tx_frames_owed[NumXgmii] = '{0, 0, 0};

  // INGRESS TIME FEED
  always @(posedge clk_core) begin
    if (starts.size() != 0 && !rst_core) begin
      start_t next;
      next = starts.pop_front();
      start       <= 1'b1;
      start_port  <= PortW'(next.port);
      start_cycle <= next.cycle;
      start_lane4 <= next.lane4;
    end else begin
      start <= 1'b0;
    end
  end

  // INGRESS TIME CHECK
  // The result is compared with T at the edge that sampled the start word, and
  // the frame is then owed to the ports that PRP forwards it to.
  always @(posedge clk_core) begin
    if (done && !rst_core) begin
      int  port;
      real reference;
      real offset;
      port = int'(done_port);
      if (rx_reference[port].size() == 0) begin
        fail($sformatf("ingress time for port %0d with no start on its pins", port));
      end else begin
        reference = rx_reference[port].pop_front() - real'(rx_latency[port]);
        offset = ts_ns(done_time) - reference;
        note_offset(offset);
        ingress_events++;
        for (int out = 0; out < NumXgmii; out++) begin
          egress_t item;
          if ((out == int'(PORT_INTERLINK)) == (port == int'(PORT_INTERLINK))) continue;
          item.in_port = port;
          item.in_reference = reference;
          item.in_time = done_time;
          item.due = int'(core_edges) + int'($urandom_range(400));
          egress_due[out].push_back(item);
          tx_frames_owed[out]++;
        end
      end
    end
  end

  // PORTS
  for (genvar p = 0; p < NumXgmii; p++) begin : g_port
    bnl_rx_if rx ();
    bnl_tx_if tx ();
    bnl_stat_if stat ();
    bnl_port_ctl_if ctl ();
    logic [DataW-1:0] rxd = {8{Idle}};
    logic [XgmiiCtlW-1:0] rxc = '1;
    logic [DataW-1:0] txd;
    logic [XgmiiCtlW-1:0] txc;

    initial begin
      #(0.1 + real'($urandom_range(6300)) / 1000.0);
      forever #(PortPeriod[p] / 2) port_clk[p] = ~port_clk[p];
    end

    bnl_port #(
        .PortIndex(p)
    ) u_port (
        .clk_core (clk_core),
        .rst_core (rst_core),
        .port_clk (port_clk[p]),
        .port_rst (port_rst[p]),
        .xgmii_rxd(rxd),
        .xgmii_rxc(rxc),
        .xgmii_txd(txd),
        .xgmii_txc(txc),
        .rx       (rx),
        .tx       (tx),
        .stat     (stat),
        .ctl      (ctl)
    );

    assign ctl.cfg = '{enable: 1'b1, max_len: LenW'(MaxVlanFrameBytes)};
    assign rx.ready = 1'b1;
    assign port_cycle[p] = ctl.cycle;

    // RECEIVE DRIVER
    // Lanes are {control, byte}, and a start goes on lane 0 or lane 4.
    logic [8:0] lanes[$];

    always @(posedge port_clk[p]) begin
      logic [DataW-1:0] data;
      logic [XgmiiCtlW-1:0] control;
      data    = {8{Idle}};
      control = '1;
      if (lanes.size() >= 8) begin
        for (int lane = 0; lane < 8; lane++) {control[lane], data[8*lane+:8]} = lanes.pop_front();
      end
      rxd <= data;
      rxc <= control;
    end

    // Reads the word sampled at this edge, before the driver's update lands.
    always @(posedge port_clk[p]) begin
      for (int lane = 0; lane < 8; lane += 4) begin
        if (rxc[lane] && rxd[8*lane+:8] == Start) begin
          rx_reference[p].push_back(time_now() + (lane == 4 ? LaneFour : 0.0));
          if (lane == 4) lane4_in++;
        end
      end
    end

    // RECEIVE WORDS INTO THE CORE
    always @(posedge clk_core) begin
      if (rx.valid && rx.word.first) starts.push_back('{p, rx.word.sof_cycle, rx.word.sof_lane4});
      if (rx.valid && rx.word.last && rx.word.error) fail($sformatf("port %0d: frame in error", p));
    end

    // EGRESS STAND-IN FOR THE EDITOR
    // The editor adds T_ref of the egress port less the ingress time and passes
    // C_ref on, both read from one edge, so that the pair stays matched.
    tx_word_t words[$];

    initial begin
      tx.valid = 1'b0;
      tx.word  = '0;
    end

    always @(posedge clk_core) begin
      if (tx.valid && tx.ready) void'(words.pop_front());
      if (words.size() == 0 && egress_due[p].size() != 0 && !rst_core
          && int'(core_edges) >= egress_due[p][0].due) begin
        egress_t item;
        tx_want_t want;
        logic [63:0] field;
        int length;
        item = egress_due[p].pop_front();
        length = 64 + int'($urandom_range(200));
        want.stored = random_frame(length);
        want.corr_offset = $urandom_range(1) == 0 ? 22 : 26;
        want.field = {24'h0, $urandom(), 8'($urandom)};
        want.in_port = item.in_port;
        want.in_reference = item.in_reference;
        want.in_time = item.in_time;
        field = want.field + 64'(ts_t'(time_bus.ref_time[p] - item.in_time));
        for (int i = 0; i < 8; i++) want.stored[want.corr_offset+i] = field[63-8*i-:8];
        for (int w = 0; w < (length + 7) / 8; w++) begin
          tx_word_t word;
          word = '0;
          word.first = w == 0;
          word.last = w == (length + 7) / 8 - 1;
          word.bytes = BytesW'(word.last ? length - 8 * w : 8);
          word.ptp_update = w == 0;
          word.corr_offset = LenW'(want.corr_offset);
          word.ref_cycle = time_bus.ref_cycle[p];
          for (int i = 0; i < 8; i++)
          if (8 * w + i < length) word.data[8*i+:8] = want.stored[8*w+i];
          words.push_back(word);
        end
        for (int i = 0; i < 8; i++) want.stored[want.corr_offset+i] = want.field[63-8*i-:8];
        tx_want[p].push_back(want);
      end
      tx.valid <= words.size() != 0;
      if (words.size() != 0) tx.word <= words[0];
    end

    // TRANSMIT MONITOR
    // The reference is the edge that samples the start word, as on receive.
    wire_state_e wire_state = WIRE_IDLE;
    int preamble = 0;
    real out_reference = 0.0;
    byte_q_t wire_bytes;

    always @(posedge port_clk[p]) begin
      for (int lane = 0; lane < 8; lane++) begin
        logic control;
        logic [7:0] value;
        control = txc[lane];
        value   = txd[8*lane+:8];
        case (wire_state)
          WIRE_IDLE: begin
            if (control && value == Start) begin
              out_reference = time_now() + (lane == 4 ? LaneFour : 0.0);
              if (lane == 4) lane4_out++;
              wire_state = WIRE_PREAMBLE;
              preamble   = 0;
              wire_bytes.delete();
            end
          end
          WIRE_PREAMBLE: begin
            preamble++;
            if (preamble == 7) wire_state = WIRE_DATA;
          end
          default: begin
            if (control) begin
              if (value != Terminate)
                fail($sformatf("port %0d: control %02x in a frame", p, value));
              else tx_check(wire_bytes, out_reference);
              wire_state = WIRE_IDLE;
            end else begin
              wire_bytes.push_back(value);
            end
          end
        endcase
      end
    end

    // The added correction against the residence between the two reference
    // points, and the egress time against the testbench's T.
    function automatic void tx_check(byte_q_t got, real reference);
      tx_want_t want;
      byte_q_t body;
      logic [63:0] field;
      real added;
      real residence;
      tx_frames_seen[p]++;
      if (tx_want[p].size() == 0) begin
        fail($sformatf("port %0d: frame sent that was never queued", p));
        return;
      end
      want = tx_want[p].pop_front();
      for (int i = 0; i < int'(got.size()) - 4; i++) body.push_back(got[i]);
      if (got.size() < 64 || fcs_of(body) != {got[$], got[$-1], got[$-2], got[$-3]}) begin
        fail($sformatf("port %0d: bad FCS on an updated frame", p));
        return;
      end
      for (int i = 0; i < 8; i++) field[63-8*i-:8] = body[want.corr_offset+i];
      for (int i = 0; i < 8; i++) body[want.corr_offset+i] = want.field[63-8*i-:8];
      if (!same(body, want.stored)) fail($sformatf("port %0d: bytes outside the field changed", p));
      added = real'(longint'(field - want.field)) / 65536.0;
      residence = reference - want.in_reference;
      note_offset(added + ts_ns(want.in_time) - reference);
      egress_events++;
      if (residence_error_max < added - residence) residence_error_max = added - residence;
      if (residence_error_max < residence - added) residence_error_max = residence - added;
      if (added - residence > 2.0 * EventBound || residence - added > 2.0 * EventBound) begin
        fail($sformatf(
             "port %0d to %0d: added %.3f ns, residence %.3f ns", want.in_port, p, added, residence
             ));
      end
    endfunction
  end

  function automatic void put_frame(int port, int length, bit lane4, int gap);
    byte_q_t frame;
    frame = random_frame(length - 4);
    append_fcs(frame);
    while (lane_count(port) % 8 != (lane4 ? 4 : 0)) put_lane(port, 1'b1, Idle);
    put_lane(port, 1'b1, Start);
    for (int i = 0; i < 6; i++) put_lane(port, 1'b0, 8'h55);
    put_lane(port, 1'b0, 8'hD5);
    foreach (frame[i]) put_lane(port, 1'b0, frame[i]);
    put_lane(port, 1'b1, Terminate);
    for (int i = 1; i < gap; i++) put_lane(port, 1'b1, Idle);
    rx_frames_sent[port]++;
  endfunction

  function automatic void put_lane(int port, bit control, logic [7:0] value);
    case (port)
      0: g_port[0].lanes.push_back({control, value});
      1: g_port[1].lanes.push_back({control, value});
      default: g_port[2].lanes.push_back({control, value});
    endcase
  endfunction

  function automatic int lane_count(int port);
    case (port)
      0: return g_port[0].lanes.size();
      1: return g_port[1].lanes.size();
      default: return g_port[2].lanes.size();
    endcase
  endfunction

  // The driver sends whole words only, so fewer than eight lanes are never sent.
  function automatic bit lanes_left();
    return lane_count(0) >= 8 || lane_count(1) >= 8 || lane_count(2) >= 8;
  endfunction

  // STIMULUS
  // Frames arrive on every port at about 40 % of line rate, so that the
  // interlink can send the copies of both LANs.
  initial begin
    int frames;
    int waited;
    frames = 150;
    void'($value$plusargs("frames=%d", frames));
    for (int p = 0; p < NumXgmii; p++) rx_latency[p] = int'($urandom_range(300));

    repeat (20) @(posedge clk_core);
    for (int p = 0; p < NumXgmii; p++) begin
      case (p)
        0: @(posedge port_clk[0]);
        1: @(posedge port_clk[1]);
        default: @(posedge port_clk[2]);
      endcase
      port_rst[p] <= 1'b0;
    end
    @(posedge clk_core);
    rst_core <= 1'b0;
    waited = 0;
    while (!g_port[0].ctl.port_ready || !g_port[1].ctl.port_ready || !g_port[2].ctl.port_ready
           || !g_port[0].ctl.link_up || !g_port[1].ctl.link_up || !g_port[2].ctl.link_up) begin
      @(posedge clk_core);
      waited++;
      if (waited > 20_000) $fatal(1, "ports never became ready");
    end
    repeat (200) @(posedge clk_core);

    for (int i = 0; i < frames; i++) begin
      for (int p = 0; p < NumXgmii; p++) begin
        int length;
        length = 64 + int'($urandom_range(236));
        put_frame(p, length, 1'($urandom_range(1)), 12 + int'($urandom_range(3 * length)));
      end
    end

    waited = 0;
    while (lanes_left() || tx_frames_seen[0] < tx_frames_owed[0]
           || tx_frames_seen[1] < tx_frames_owed[1] || tx_frames_seen[2] < tx_frames_owed[2]
           || ingress_events < 3 * frames) begin
      @(posedge clk_core);
      waited++;
      if (waited > 300_000) begin
        fail($sformatf(
             "%0d ingress times and %0d of %0d egress frames after %0d core cycles",
             ingress_events,
             egress_events,
             tx_frames_owed[0] + tx_frames_owed[1] + tx_frames_owed[2],
             waited
             ));
        break;
      end
    end
    repeat (100) @(posedge clk_core);

    // every time stamp within the sampling error of one common offset from T
    $display("BNL_INFO %0d ingress times, %0d egress corrections, lane-4 starts %0d in and %0d out",
             ingress_events, egress_events, lane4_in, lane4_out);
    $display("BNL_INFO time stamps lie %.3f to %.3f ns from the published T at the sampling edge",
             offset_min - published_offset, offset_max - published_offset);
    $display("BNL_MEASURE tsu_time_spread_ns=%.3f tsu_residence_error_ns=%.3f",
             offset_max - offset_min, residence_error_max);
    if (offset_max - offset_min > 2.0 * EventBound) begin
      fail($sformatf(
           "time stamps spread over %.3f ns, more than twice the %.3f ns sampling error",
           offset_max - offset_min,
           EventBound
           ));
    end
    if (ingress_events != 3 * frames) begin
      fail($sformatf("%0d ingress times for %0d frames", ingress_events, 3 * frames));
    end
    if (egress_events != 4 * frames) begin
      fail($sformatf("%0d egress corrections for %0d frames", egress_events, 4 * frames));
    end
    if (lane4_in == 0 || lane4_out == 0) fail("no lane-4 start in one of the directions");
    for (int p = 0; p < NumXgmii; p++) begin
      if (rx_reference[p].size() != 0) fail($sformatf("port %0d: starts with no ingress time", p));
    end

    if (errors == 0) begin
      $display("BNL_TEST_PASS");
    end else begin
      $fatal(1, "%0d checks failed", errors);
    end
    $finish;
  end

endmodule
/* verilator lint_on BLKSEQ */
/* verilator lint_on PROCASSINIT */
/* verilator lint_on MULTIDRIVENPROC */
