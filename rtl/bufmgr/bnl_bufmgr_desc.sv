// Descriptor table with SECDED, its access arbiter and the poisoned-handle flags.
module bnl_bufmgr_desc
  import bnl_pkg::*;
#(
    parameter  int NumRequesters = 6,
    localparam int TagW          = $clog2(NumRequesters)
) (
    input  logic                      clk,
    input  logic                      rst,
    // DESCRIPTOR WRITE (never stalls)
    input  logic                      write_valid,
    input  cell_t                     write_handle,
    input  desc_t                     write_desc,
    // READ REQUESTS, LOWEST INDEX FIRST
    input  logic  [NumRequesters-1:0] read_valid,
    input  cell_t [NumRequesters-1:0] read_handle,
    output logic  [NumRequesters-1:0] read_ready,
    // READ RESPONSES, IN GRANT ORDER
    output logic                      resp_valid,
    output logic  [         TagW-1:0] resp_tag,
    output cell_t                     resp_handle,
    output logic                      resp_bad,
    output desc_t                     resp_desc,
    // ERROR INJECTION
    input  logic                      inject_armed,
    input  mem_e                      inject_mem,
    input  logic  [   InjectBitW-1:0] inject_bit_a,
    input  logic  [   InjectBitW-1:0] inject_bit_b,
    input  logic                      inject_double,
    output logic                      inject_consumed,
    // ERRORS
    output logic                      corrected,
    output logic                      uncorrectable,
    output logic  [     NumCells-1:0] poison_map
);

  localparam int CodeW = secded_code_w(DescW);
  localparam int ReadLatency = 4;  // grant to response
  localparam int FixDepth = ReadLatency;
  localparam int FixIndexW = $clog2(FixDepth);

  // GRANT
  logic                  grant_valid;
  logic  [     TagW-1:0] grant_tag;
  cell_t                 grant_handle;
  desc_t                 encode_desc;
  logic  [    CodeW-1:0] write_code;
  logic  [    CodeW-1:0] flip;
  logic                  inject_now;
  logic                  inject_taken;

  // RAM PORT
  logic                  ram_en;
  logic                  ram_we;
  cell_t                 ram_addr;
  logic  [    CodeW-1:0] ram_wdata;
  logic  [    CodeW-1:0] ram_rdata;

  // READ PIPELINE
  logic                  s1_valid;
  logic  [     TagW-1:0] s1_tag;
  cell_t                 s1_handle;
  logic                  s1_poisoned;
  logic                  s2_valid;
  logic  [     TagW-1:0] s2_tag;
  cell_t                 s2_handle;
  logic                  s2_poisoned;
  logic                  s2_stale;
  logic                  s2_fixed;
  logic                  s3_valid;
  logic  [     TagW-1:0] s3_tag;
  cell_t                 s3_handle;
  logic                  s3_poisoned;
  logic                  s3_stale;
  logic                  s3_fixed;
  logic  [    CodeW-1:0] s3_code;
  desc_t                 s3_desc;
  logic                  s3_single;
  logic                  s3_double;
  logic                  s4_poisoned;
  logic                  s4_single;
  logic                  s4_double;
  logic                  s4_stale;
  logic                  s4_fixed;
  logic                  already_poisoned;
  logic                  already_fixed;
  logic                  stale_now;

  // WRITE-BACK OF CORRECTED DESCRIPTORS
  logic                  fix_load;
  logic                  fix_valid;
  logic                  fix_issue;
  logic  [ FixDepth-1:0] fix_held;
  cell_t [ FixDepth-1:0] fix_handles;
  desc_t [ FixDepth-1:0] fix_descs;
  logic  [ FixDepth-1:0] fix_matches;
  logic  [FixIndexW-1:0] fix_slot;
  logic  [FixIndexW-1:0] free_slot;
  cell_t                 fix_handle;
  desc_t                 fix_desc;
  /* verilator lint_off UNUSEDSIGNAL */  // watched by the bound checker
  logic                  fix_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // ARBITER
  // The commit write goes first, then a pending write-back, then the reads. Reads
  // are also held while a single-bit error is at the response, so no more
  // corrections can follow it than reads in flight, and the write-back queue
  // holds them all.
  assign fix_issue = fix_valid && !write_valid;

  always_comb begin
    grant_valid = 1'b0;
    grant_tag   = '0;
    read_ready  = '0;
    if (!write_valid && !fix_valid && !(resp_valid && s4_single)) begin
      for (int r = NumRequesters - 1; r >= 0; r--) begin
        if (read_valid[r]) begin
          grant_valid = 1'b1;
          grant_tag   = TagW'(r);
        end
      end
      if (grant_valid) read_ready[grant_tag] = 1'b1;
    end
    grant_handle = read_handle[grant_tag];
  end

  // ENCODE
  assign encode_desc = write_valid ? write_desc : fix_desc;

  bnl_secded_enc #(
      .DataW(DescW)
  ) u_enc (
      .data(encode_desc),
      .code(write_code)
  );

  assign inject_now = write_valid && inject_armed && !inject_taken &&
      (inject_mem == MEM_DESCRIPTOR);

  always_comb begin
    flip = '0;
    if (inject_now) begin
      if (inject_bit_a < InjectBitW'(CodeW)) flip[inject_bit_a[$clog2(CodeW)-1:0]] = 1'b1;
      if (inject_double && inject_bit_b < InjectBitW'(CodeW))
        flip[inject_bit_b[$clog2(CodeW)-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      inject_taken <= 1'b0;
      inject_consumed <= 1'b0;
    end else begin
      inject_taken <= inject_armed && (inject_taken || inject_now);
      inject_consumed <= inject_now;
    end
  end

  // RAM INPUTS
  always_ff @(posedge clk) begin
    if (rst) begin
      ram_en   <= 1'b0;
      ram_we   <= 1'b0;
      s1_valid <= 1'b0;
    end else begin
      ram_en   <= write_valid || fix_issue || grant_valid;
      ram_we   <= write_valid || fix_issue;
      s1_valid <= grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    ram_addr <= write_valid ? write_handle : fix_issue ? fix_handle : grant_handle;
    ram_wdata <= write_code ^ flip;
    s1_tag <= grant_tag;
    s1_handle <= grant_handle;
    s1_poisoned <= poison_map[grant_handle];
  end

  bnl_ram_sp #(
      .Width(CodeW),
      .Depth(NumCells)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // READ DATA REGISTER AND DECODE
  always_ff @(posedge clk) begin
    if (rst) begin
      s2_valid   <= 1'b0;
      s3_valid   <= 1'b0;
      resp_valid <= 1'b0;
    end else begin
      s2_valid   <= s1_valid;
      s3_valid   <= s2_valid;
      resp_valid <= s3_valid;
    end
  end

  // A read in flight returns the word as it was when the read was granted,
  // because no write shares the grant cycle. It is stale once the commit writes
  // its handle, and must not be written back then. It is fixed once a write-back
  // of its handle is under way, and its correction has then been counted.
  always_ff @(posedge clk) begin
    s2_tag <= s1_tag;
    s2_handle <= s1_handle;
    s2_poisoned <= s1_poisoned;
    s2_stale <= write_valid && write_handle == s1_handle;
    s2_fixed <= fix_load && resp_handle == s1_handle;
    s3_tag <= s2_tag;
    s3_handle <= s2_handle;
    s3_poisoned <= s2_poisoned;
    s3_stale <= s2_stale || (write_valid && write_handle == s2_handle);
    s3_fixed <= s2_fixed || (fix_load && resp_handle == s2_handle);
    s3_code <= ram_rdata;
  end

  bnl_secded_dec #(
      .DataW(DescW)
  ) u_dec (
      .code        (s3_code),
      .data        (s3_desc),
      .single_error(s3_single),
      .double_error(s3_double)
  );

  always_ff @(posedge clk) begin
    resp_tag <= s3_tag;
    resp_handle <= s3_handle;
    resp_desc <= s3_desc;
    s4_poisoned <= s3_poisoned;
    s4_single <= s3_single;
    s4_double <= s3_double;
    s4_stale <= s3_stale || (write_valid && write_handle == s3_handle);
    s4_fixed <= s3_fixed || (fix_load && resp_handle == s3_handle);
  end

  // POISON
  // The flag is looked up again at the response, so that two reads of one bad
  // descriptor in flight together count it once.
  assign already_poisoned = s4_poisoned || poison_map[resp_handle];
  assign already_fixed = s4_fixed || (fix_matches != '0);
  assign resp_bad = already_poisoned || s4_double;
  assign corrected = resp_valid && s4_single && !already_poisoned && !already_fixed;
  assign uncorrectable = resp_valid && s4_double && !already_poisoned;

  always_ff @(posedge clk) begin
    if (rst) begin
      poison_map <= '0;
    end else begin
      if (uncorrectable) poison_map[resp_handle] <= 1'b1;
      if (write_valid) poison_map[write_handle] <= 1'b0;
    end
  end

  // WRITE-BACK QUEUE
  // A corrected word is written back unless the commit has rewritten its handle
  // since the read. Every correction that is counted waits here until it is
  // written, and a commit write of its handle cancels it.
  assign stale_now = s4_stale || (write_valid && write_handle == resp_handle);
  assign fix_load  = corrected && !stale_now;
  assign fix_valid = fix_held != '0;
  assign fix_full  = fix_held == '1;

  always_comb begin
    for (int i = 0; i < FixDepth; i++) begin
      fix_matches[i] = fix_held[i] && fix_handles[i] == resp_handle;
    end
  end

  always_comb begin
    fix_slot  = '0;
    free_slot = '0;
    for (int i = FixDepth - 1; i >= 0; i--) begin
      if (fix_held[i]) fix_slot = FixIndexW'(i);
      if (!fix_held[i]) free_slot = FixIndexW'(i);
    end
  end

  assign fix_handle = fix_handles[fix_slot];
  assign fix_desc   = fix_descs[fix_slot];

  always_ff @(posedge clk) begin
    if (rst) begin
      fix_held <= '0;
    end else begin
      for (int i = 0; i < FixDepth; i++) begin
        if (fix_load && free_slot == FixIndexW'(i)) begin
          fix_held[i] <= 1'b1;
        end else if (fix_issue && fix_slot == FixIndexW'(i)) begin
          fix_held[i] <= 1'b0;
        end else if (write_valid && write_handle == fix_handles[i]) begin
          fix_held[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < FixDepth; i++) begin
      if (fix_load && free_slot == FixIndexW'(i)) begin
        fix_handles[i] <= resp_handle;
        fix_descs[i]   <= resp_desc;
      end
    end
  end

endmodule
