// Destination masks of the admission stage in every box mode, against a model of the rules.
module bnl_fwd_admit_tb;
  import bnl_pkg::*;

  localparam int WatchdogCycles = 400_000;
  localparam logic [MacW-1:0] BoxMac = 48'h02_00_00_00_00_01;
  localparam logic [MacW-1:0] Broadcast = '1;
  localparam port_mask_t MaskHost = port_mask_t'(1 << PORT_HOST);
  localparam port_mask_t MaskInterlink = port_mask_t'(1 << PORT_INTERLINK);

  logic clk = 1'b0;
  logic rst = 1'b1;
  box_mode_e box_mode = MODE_PRP;
  logic host_broadcast = 1'b0;
  logic host_multicast = 1'b0;
  logic host_supervision = 1'b0;
  logic host_promiscuous = 1'b0;
  logic req_valid = 1'b0;
  admit_req_t req = '0;
  logic resp_valid;
  admit_resp_t resp;
  logic answered;
  port_mask_t drop;
  logic [CellsInFrameW-1:0] resp_cells;

  logic [7:0][ClassW-1:0] pcp_class;
  logic [NumPorts-1:0][ClassW-1:0] default_class;
  logic [NumPorts-1:0][7:0][CellCountW-1:0] admit_threshold;
  cell_count_t [NumPorts-1:0][NumClasses-1:0] occupancy;

  int cycles = 0;
  int errors = 0;
  int checked[4];  // answers checked per mode
  int ring_onward = 0;
  int ring_to_interlink = 0;
  int coupling_host_interlink = 0;
  int coupling_through = 0;  // first copies to a ring node kept off port 2

  always #1 clk = !clk;

  // Every frame fits, so the answer's accept mask equals its destinations.
  always_comb begin
    for (int pcp = 0; pcp < 8; pcp++) pcp_class[pcp] = ClassW'(pcp % NumClasses);
    for (int p = 0; p < NumPorts; p++) begin
      default_class[p] = '0;
      for (int c = 0; c < 8; c++) admit_threshold[p][c] = CellCountW'(NumCells);
      for (int c = 0; c < NumClasses; c++) occupancy[p][c] = '0;
    end
  end

  bnl_fwd_admit u_dut (
      .clk             (clk),
      .rst             (rst),
      .box_mode        (box_mode),
      .box_mac         (BoxMac),
      .pcp_class       (pcp_class),
      .default_class   (default_class),
      .ptp_class       (class_t'(NumClasses - 1)),
      .admit_threshold (admit_threshold),
      .host_broadcast  (host_broadcast),
      .host_multicast  (host_multicast),
      .host_supervision(host_supervision),
      .host_promiscuous(host_promiscuous),
      .accepting       ('1),
      .occupancy       (occupancy),
      .req_valid       (req_valid),
      .req             (req),
      .resp_valid      (resp_valid),
      .resp            (resp),
      .answered        (answered),
      .drop            (drop),
      .resp_cells      (resp_cells)
  );

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) $fatal(1, "cycle watchdog expired after %0d cycles", cycles);
  end

  // MODEL
  function automatic logic host_filter(admit_req_t r);
    logic is_box;
    logic is_broadcast;
    logic is_multicast;
    is_box = r.dst_mac == BoxMac;
    is_broadcast = r.dst_mac == Broadcast;
    is_multicast = r.dst_mac[MacW-8] && !is_broadcast;
    return is_box || (is_broadcast && host_broadcast) || (is_multicast && host_multicast)
        || host_promiscuous;
  endfunction

  // PRP mode: the rules of the released block
  function automatic port_mask_t prp_dest(admit_req_t r);
    port_mask_t dest;
    logic from_lan;
    from_lan = r.src == PORT_LAN_A || r.src == PORT_LAN_B;
    dest = '0;
    if (from_lan && r.supervision) begin
      dest[PORT_HOST] = host_supervision;
    end else if (from_lan) begin
      dest[PORT_INTERLINK] = 1'b1;
      dest[PORT_HOST] = host_filter(r);
    end else if (r.src == PORT_INTERLINK) begin
      dest = MaskLans;
      dest[PORT_HOST] = host_filter(r);
    end else begin
      dest = r.host_dest_mask & ~MaskHost;
    end
    if (r.discard && !(from_lan && r.ptp_event)) dest = '0;
    return dest;
  endfunction

  // HSR modes
  function automatic port_mask_t ring_dest(admit_req_t r);
    port_mask_t dest;
    logic coupling;
    logic to_box;
    logic first_copy;
    logic wanted_on_interlink;
    coupling = box_mode == MODE_HSR_PRP_A || box_mode == MODE_HSR_PRP_B;
    to_box = r.dst_mac == BoxMac;
    first_copy = !r.discard || r.ptp_event;
    dest = '0;
    unique case (r.src)
      PORT_LAN_A, PORT_LAN_B: begin
        if (!r.hsr_tagged) return to_box ? MaskHost : '0;
        if (r.own_frame || r.ring_repeat) return '0;
        if (!to_box && !r.dst_proxied) dest[r.src==PORT_LAN_A?PORT_LAN_B : PORT_LAN_A] = 1'b1;
        if (!first_copy) return dest;
        if (r.supervision) begin
          dest[PORT_HOST] = host_supervision;
          return dest;
        end
        dest[PORT_HOST] = host_filter(r);
        // A unicast to a ring node stays off port 2, and in the coupling modes
        // so does every frame of this PRP network.
        wanted_on_interlink = r.dst_mac[MacW-8] || r.dst_proxied || (!r.dst_ring_node && !to_box);
        if (coupling && r.own_net) wanted_on_interlink = 1'b0;
        dest[PORT_INTERLINK] = wanted_on_interlink;
      end
      PORT_INTERLINK: begin
        dest = MaskLans;
        dest[PORT_HOST] = host_filter(r) && first_copy;
      end
      default: begin
        if (r.discard) return '0;
        dest = r.host_dest_mask & ~MaskHost;
        if (coupling && !r.supervision && (r.host_dest_mask & MaskLans) != '0) begin
          dest[PORT_INTERLINK] = 1'b1;
        end
      end
    endcase
    return dest;
  endfunction

  function automatic port_mask_t model_dest(admit_req_t r);
    return (box_mode == MODE_PRP) ? prp_dest(r) : ring_dest(r);
  endfunction

  // STIMULUS
  function automatic admit_req_t random_request();
    admit_req_t r;
    r = '0;
    r.src = port_e'($urandom_range(3));
    unique case ($urandom_range(
        4
    ))
      0: r.dst_mac = BoxMac;
      1: r.dst_mac = Broadcast;
      2: r.dst_mac = {8'h01, 40'($urandom())};
      default: r.dst_mac = {8'h02, 8'h00, 32'($urandom())};
    endcase
    r.pcp = 3'($urandom());
    r.vlan_tagged = 1'($urandom());
    r.ptp_event = $urandom_range(7) == 0;
    r.supervision = $urandom_range(5) == 0;
    r.discard = $urandom_range(2) == 0;
    r.host_dest_mask = port_mask_t'($urandom());
    r.num_cells = CellsInFrameW'($urandom_range(1, 3));
    r.hsr_tagged = $urandom_range(5) != 0;
    r.own_frame = $urandom_range(7) == 0;
    r.ring_repeat = $urandom_range(7) == 0;
    r.dst_proxied = !r.dst_mac[MacW-8] && r.dst_mac != BoxMac && $urandom_range(3) == 0;
    r.dst_ring_node = !r.dst_mac[MacW-8] && $urandom_range(2) == 0;
    r.own_net = $urandom_range(3) == 0;
    return r;
  endfunction

  // The answer comes AdmitLatency cycles after each request, and requests are
  // two cycles apart at the closest.
  port_mask_t expected_queue[$];

  always @(posedge clk) begin
    if (resp_valid) begin
      port_mask_t expected;
      if (expected_queue.size() == 0) begin
        errors++;
        $error("answer without a request");
      end else begin
        expected = expected_queue.pop_front();
        if (resp.dest !== expected || resp.accept !== expected) begin
          errors++;
          $error("mode %0d: dest %b accept %b, expected %b", box_mode, resp.dest, resp.accept,
                 expected);
        end
        checked[box_mode]++;
        if (box_mode != MODE_PRP && (resp.dest & MaskLans) != '0) ring_onward++;
        if (box_mode != MODE_PRP && resp.dest[PORT_INTERLINK]) ring_to_interlink++;
      end
    end
  end

  task automatic send(admit_req_t r);
    port_mask_t expected;
    expected = model_dest(r);
    if (box_mode inside {MODE_HSR_PRP_A, MODE_HSR_PRP_B} && r.src == PORT_HOST
        && expected[PORT_INTERLINK] && (r.host_dest_mask & MaskInterlink) == '0) begin
      coupling_host_interlink++;
    end
    if (box_mode inside {MODE_HSR_PRP_A, MODE_HSR_PRP_B} && r.src inside {PORT_LAN_A, PORT_LAN_B}
        && r.hsr_tagged && !r.own_frame && !r.ring_repeat && !r.supervision
        && (!r.discard || r.ptp_event) && !r.own_net && !r.dst_mac[MacW-8] && !r.dst_proxied
        && r.dst_ring_node && !expected[PORT_INTERLINK]) begin
      coupling_through++;
    end
    @(negedge clk);
    req_valid = 1'b1;
    req = r;
    expected_queue.push_back(expected);
    @(negedge clk);
    req_valid = 1'b0;
    req = random_request();  // held fields must not matter between requests
    repeat ($urandom_range(1)) @(negedge clk);
  endtask

  initial begin
    int requests;
    if (!$value$plusargs("requests=%d", requests)) requests = 4000;
    repeat (4) @(negedge clk);
    rst = 1'b0;

    for (int mode = 0; mode < 4; mode++) begin
      box_mode = box_mode_e'(mode);
      for (int i = 0; i < requests; i++) begin
        if (i % 64 == 0) begin
          {host_promiscuous, host_supervision, host_multicast, host_broadcast} = 4'($urandom());
        end
        send(random_request());
      end
      repeat (AdmitLatency + 2) @(negedge clk);
    end

    if (expected_queue.size() != 0) begin
      errors++;
      $error("%0d requests never answered", expected_queue.size());
    end
    for (int mode = 0; mode < 4; mode++) begin
      if (checked[mode] != requests) begin
        errors++;
        $error("mode %0d: %0d answers checked of %0d", mode, checked[mode], requests);
      end
    end
    if (ring_onward == 0 || ring_to_interlink == 0 || coupling_host_interlink == 0
        || coupling_through == 0) begin
      errors++;
      $error(
          "rule not reached: onward %0d, to port 2 %0d, coupling host to port 2 %0d, coupling through %0d",
          ring_onward, ring_to_interlink, coupling_host_interlink, coupling_through);
    end
    $display(
        "BNL_INFO answers checked per mode %0d %0d %0d %0d, ring onward %0d, ring to port 2 %0d",
        checked[0], checked[1], checked[2], checked[3], ring_onward, ring_to_interlink);
    if (errors != 0) $fatal(1, "destination check found %0d errors", errors);
    $display("BNL_TEST_PASS");
    $finish;
  end

endmodule

bind bnl_fwd_admit bnl_fwd_admit_checker u_checker (
    .clk       (clk),
    .rst       (rst),
    .box_mode  (box_mode),
    .box_mac   (box_mac),
    .req       (req),
    .resp_valid(resp_valid),
    .dest      (resp.dest)
);
