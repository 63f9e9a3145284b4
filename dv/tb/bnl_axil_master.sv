// AXI4-Lite master model with random channel delays.
// Models keep their own state in variables updated in order within one edge.
/* verilator lint_off BLKSEQ */
// Model counters start at their declared values and are updated in place.
/* verilator lint_off PROCASSINIT */
module bnl_axil_master #(
    parameter int AddrW = 16,
    parameter int DataW = 32
) (
    input  logic               clk,
    input  logic               rst,
    output logic [  AddrW-1:0] awaddr,
    output logic [        2:0] awprot,
    output logic               awvalid,
    input  logic               awready,
    output logic [  DataW-1:0] wdata,
    output logic [DataW/8-1:0] wstrb,
    output logic               wvalid,
    input  logic               wready,
    input  logic [        1:0] bresp,
    input  logic               bvalid,
    output logic               bready,
    output logic [  AddrW-1:0] araddr,
    output logic [        2:0] arprot,
    output logic               arvalid,
    input  logic               arready,
    input  logic [  DataW-1:0] rdata,
    input  logic [        1:0] rresp,
    input  logic               rvalid,
    output logic               rready
);

  int max_delay = 3;  // random cycles before each handshake
  bit zero_delay = 0;  // start on the next edge, for accesses right after a reset
  bit hold_responses = 0;  // bready and rready stay low until cleared or a reset
  bit ready_idle = 0;  // bready and rready high while no access is in flight, reset or not
  bit write_busy = 0;
  bit read_busy = 0;
  longint protocol_errors = 0;
  realtime ar_time = -1.0;  // edge of the last accepted address or data
  realtime aw_time = -1.0;
  realtime w_time = -1.0;

  initial begin
    awaddr  = '0;
    awprot  = '0;
    awvalid = 1'b0;
    wdata   = '0;
    wstrb   = '0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    araddr  = '0;
    arprot  = '0;
    arvalid = 1'b0;
    rready  = 1'b0;
  end

  // Each access runs in a server process below, and a task call only hands it
  // the request and waits. Verilator inlines a task body at every call site of
  // the testbench, and the handshake loops made that code very large.
  logic [AddrW-1:0] write_address;
  logic [DataW-1:0] write_data;
  logic [DataW/8-1:0] write_strobes;
  logic [1:0] write_resp;
  int write_delays[3];  // address, data and response, drawn by the caller
  bit write_requested = 0;
  logic [AddrW-1:0] read_address;
  logic [DataW-1:0] read_data;
  logic [1:0] read_resp;
  int read_delays[2];  // address and data
  bit read_requested = 0;

  // The delays are drawn in the caller's process, as before the servers, from
  // a class function that Verilator does not copy into every call site.
  class delay_source;
    static function int draw(int max_delay, bit zero_delay);
      return zero_delay ? 0 : $urandom_range(max_delay, 0);
    endfunction
  endclass

  task automatic write(input logic [AddrW-1:0] addr, input logic [DataW-1:0] data,
                       output logic [1:0] resp);
    write_strobe(addr, data, '1, resp);
  endtask

  task automatic write_strobe(input logic [AddrW-1:0] addr, input logic [DataW-1:0] data,
                              input logic [DataW/8-1:0] strobe, output logic [1:0] resp);
    wait (!write_busy);
    write_busy = 1;
    write_address = addr;
    write_data = data;
    write_strobes = strobe;
    foreach (write_delays[i]) write_delays[i] = delay_source::draw(max_delay, zero_delay);
    write_requested = 1;
    wait (!write_requested);
    resp = write_resp;
    write_busy = 0;
  endtask

  task automatic read(input logic [AddrW-1:0] addr, output logic [DataW-1:0] data,
                      output logic [1:0] resp);
    wait (!read_busy);
    read_busy = 1;
    read_address = addr;
    foreach (read_delays[i]) read_delays[i] = delay_source::draw(max_delay, zero_delay);
    read_requested = 1;
    wait (!read_requested);
    data = read_data;
    resp = read_resp;
    read_busy = 0;
  endtask

  // WRITE SERVER
  initial begin
    forever begin
      wait (write_requested || ready_idle);
      if (!write_requested) begin
        @(posedge clk);
        bready <= ready_idle;
        continue;
      end
      while (rst) @(posedge clk);
      fork
        begin
          repeat (write_delays[0]) @(posedge clk);
          awaddr  <= write_address;
          awvalid <= 1'b1;
          do @(posedge clk); while (!awready && !rst);
          aw_time = $realtime;
          awvalid <= 1'b0;
        end
        begin
          repeat (write_delays[1]) @(posedge clk);
          wdata  <= write_data;
          wstrb  <= write_strobes;
          wvalid <= 1'b1;
          do @(posedge clk); while (!wready && !rst);
          w_time = $realtime;
          wvalid <= 1'b0;
        end
      join
      if (hold_responses) begin
        while (hold_responses && !rst) @(posedge clk);
        if (rst) begin
          // a reset ends the access with its response never taken
          write_resp = 2'b11;
          bready <= ready_idle;
          write_requested = 0;
          continue;
        end
      end
      repeat (write_delays[2]) @(posedge clk);
      bready <= 1'b1;
      do @(posedge clk); while (!bvalid && !rst);
      write_resp = rst ? 2'b11 : bresp;
      bready <= 1'b0;
      write_requested = 0;
    end
  end

  // READ SERVER
  initial begin
    forever begin
      wait (read_requested || ready_idle);
      if (!read_requested) begin
        @(posedge clk);
        rready <= ready_idle;
        continue;
      end
      while (rst) @(posedge clk);
      repeat (read_delays[0]) @(posedge clk);
      araddr  <= read_address;
      arvalid <= 1'b1;
      do @(posedge clk); while (!arready && !rst);
      ar_time = $realtime;
      arvalid <= 1'b0;
      if (hold_responses) begin
        while (hold_responses && !rst) @(posedge clk);
        if (rst) begin
          read_resp = 2'b11;
          rready <= ready_idle;
          read_requested = 0;
          continue;
        end
      end
      repeat (read_delays[1]) @(posedge clk);
      rready <= 1'b1;
      do @(posedge clk); while (!rvalid && !rst);
      read_data = rdata;
      read_resp = rst ? 2'b11 : rresp;
      rready <= 1'b0;
      read_requested = 0;
    end
  end

  // HANDSHAKE RULES
  // A response must never arrive without its request. Sampling on the
  // falling edge keeps the check clear of the handshake edge itself.
  always @(negedge clk) begin
    if (!rst && bvalid === 1'b1 && !write_busy) begin
      protocol_errors++;
      $error("AXI4-Lite write response without a write in flight");
    end
    if (!rst && rvalid === 1'b1 && !read_busy) begin
      protocol_errors++;
      $error("AXI4-Lite read response without a read in flight");
    end
  end

endmodule
/* verilator lint_on BLKSEQ */
/* verilator lint_on PROCASSINIT */
