// Owed masks of all handles, next-pointer recovery and the release backlog.
module bnl_bufmgr_owed
  import bnl_pkg::*;
#(
    parameter int EnqDepth = 4,
    parameter int SpaceW   = 3,
    parameter int WordW    = 32   // release backlog bitmap word
) (
    input  logic                                    clk,
    input  logic                                    rst,
    // SET AT COMMIT
    input  logic                                    set_valid,
    input  cell_t                                   set_handle,
    input  port_mask_t                              set_mask,
    // CLEARS, EACH PORT ITS OWN BIT
    input  logic       [NumPorts-1:0]               reader_clear_valid,
    input  cell_t      [NumPorts-1:0]               reader_clear_handle,
    input  logic       [NumPorts-1:0]               flush_clear_valid,
    input  cell_t      [NumPorts-1:0]               flush_clear_handle,
    // NEXT-POINTER RECOVERY
    input  logic       [NumPorts-1:0]               recover_req,
    output logic       [NumPorts-1:0]               recover_ack,
    input  logic       [NumPorts-1:0][         1:0] reader_hold_valid,
    input  cell_t      [NumPorts-1:0][         1:0] reader_hold_handle,
    input  logic       [NumPorts-1:0]               deq_pop,
    input  cell_t      [NumPorts-1:0]               deq_handle,
    input  logic       [EnqDepth-1:0]               pending_valid,
    input  enqueue_t   [EnqDepth-1:0]               pending,
    // RELEASE BACKLOG
    input  logic       [  SpaceW-1:0]               release_space,
    output logic                                    release_pick,
    output cell_t                                   release_handle,
    input  logic                                    release_done,
    input  cell_t                                   release_done_handle,
    // STATE
    output logic       [NumPorts-1:0][NumCells-1:0] owed_map,
    output logic       [NumCells-1:0]               releasing_map,
    output logic       [NumCells-1:0]               live_map
);

  // Handles are carried predecoded into two one-hot halves, so that the stage that
  // updates the masks needs only an AND2 to select a cell.
  localparam int LowW = CellW / 2;
  localparam int HighW = CellW - LowW;
  localparam int NumLow = 1 << LowW;
  localparam int NumHigh = 1 << HighW;
  localparam int NumKeep = 3 + EnqDepth;  // held, popped and on the way to the queues

  typedef struct packed {
    logic [NumHigh-1:0] high;
    logic [NumLow-1:0]  low;
  } onehot_t;

  typedef enum logic [1:0] {
    RECOVER_IDLE,
    RECOVER_CLEAR,
    RECOVER_APPLY,
    RECOVER_ACK
  } recover_state_e;

  function automatic onehot_t predecode(input logic valid, input cell_t handle);
    predecode = '0;
    if (valid) begin
      predecode.high[handle[CellW-1:LowW]] = 1'b1;
      predecode.low[handle[LowW-1:0]] = 1'b1;
    end
  endfunction

  function automatic logic [NumCells-1:0] expand(input onehot_t handle);
    for (int h = 0; h < NumCells; h++) begin
      expand[h] = handle.high[h>>LowW] && handle.low[h%NumLow];
    end
  endfunction

  recover_state_e                              recover_state;
  logic           [   PortW-1:0]               recover_port;
  logic           [   PortW-1:0]               request_port;

  // REQUEST STAGE
  onehot_t        [NumPorts-1:0]               reader_clear;
  onehot_t        [NumPorts-1:0]               flush_clear;
  onehot_t                                     set_cell;
  port_mask_t                                  set_ports;
  logic                                        set_none;
  logic           [NumPorts-1:0]               recover_clear;
  onehot_t        [ NumKeep-1:0]               keep_cell;
  onehot_t        [ NumKeep-1:0]               keep_next;

  // UPDATE STAGE
  logic           [NumCells-1:0]               keep;
  logic           [NumCells-1:0]               staged_map;
  logic           [NumPorts-1:0][NumCells-1:0] clear_map;
  logic           [NumPorts-1:0][NumCells-1:0] owed_next;
  logic           [NumCells-1:0]               any_owed;
  logic           [NumCells-1:0]               any_owed_next;
  logic           [NumCells-1:0]               emptied;
  logic           [NumCells-1:0]               pending_map;
  logic           [NumCells-1:0]               pick_map;
  logic           [NumCells-1:0]               done_map;

  // RECOVERY SEQUENCE
  // The port's bits are cleared in the cycle after RECOVER_CLEAR, from the handles
  // it held in that cycle, and the acknowledge follows the clear.
  always_comb begin
    request_port = '0;
    for (int p = NumPorts - 1; p >= 0; p--) begin
      if (recover_req[p]) request_port = PortW'(p);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      recover_state <= RECOVER_IDLE;
      recover_port  <= '0;
      recover_ack   <= '0;
    end else begin
      case (recover_state)
        RECOVER_IDLE: begin
          if (recover_req != '0) begin
            recover_state <= RECOVER_CLEAR;
            recover_port  <= request_port;
          end
        end
        RECOVER_CLEAR: begin
          recover_state <= RECOVER_APPLY;
        end
        RECOVER_APPLY: begin
          recover_state <= RECOVER_ACK;
          recover_ack[recover_port] <= 1'b1;
        end
        RECOVER_ACK: begin
          if (!recover_req[recover_port]) begin
            recover_state <= RECOVER_IDLE;
            recover_ack[recover_port] <= 1'b0;
          end
        end
        default: recover_state <= RECOVER_IDLE;
      endcase
    end
  end

  // Handles that the reader holds, that are being popped, or that this unit has
  // not yet handed to the queues keep their bit, because they are in no queue
  // that the recovery empties. A handle in the commit stage needs no entry here
  // because its set is applied after the clear.
  always_comb begin
    for (int h = 0; h < 2; h++) begin
      keep_next[h] =
          predecode(reader_hold_valid[recover_port][h], reader_hold_handle[recover_port][h]);
    end
    keep_next[2] = predecode(deq_pop[recover_port], deq_handle[recover_port]);
    for (int e = 0; e < EnqDepth; e++) begin
      keep_next[3+e] =
          predecode(pending_valid[e] && pending[e].dest[recover_port], pending[e].handle);
    end
  end

  // REQUEST STAGE
  // Every set and clear is registered predecoded and applied one cycle later, in
  // the order it came in. The masks therefore run one cycle behind the requests.
  always_ff @(posedge clk) begin
    if (rst) begin
      reader_clear  <= '0;
      flush_clear   <= '0;
      set_cell      <= '0;
      set_ports     <= '0;
      set_none      <= 1'b0;
      recover_clear <= '0;
      keep_cell     <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        reader_clear[p]  <= predecode(reader_clear_valid[p], reader_clear_handle[p]);
        flush_clear[p]   <= predecode(flush_clear_valid[p], flush_clear_handle[p]);
        recover_clear[p] <= recover_state == RECOVER_CLEAR && recover_port == PortW'(p);
      end
      set_cell  <= predecode(set_valid, set_handle);
      set_ports <= set_valid ? set_mask : '0;
      set_none  <= set_valid && set_mask == '0;
      keep_cell <= (recover_state == RECOVER_CLEAR) ? keep_next : '0;
    end
  end

  // UPDATE STAGE
  always_comb begin
    keep = '0;
    for (int k = 0; k < NumKeep; k++) keep = keep | expand(keep_cell[k]);
    staged_map = expand(set_cell);
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      clear_map[p] = expand(reader_clear[p]) | expand(flush_clear[p]);
      if (recover_clear[p]) clear_map[p] = clear_map[p] | ~keep;
      owed_next[p] = owed_map[p] & ~clear_map[p];
      if (set_ports[p]) owed_next[p] = owed_next[p] | staged_map;
    end
  end

  always_comb begin
    any_owed = '0;
    any_owed_next = '0;
    for (int p = 0; p < NumPorts; p++) begin
      any_owed = any_owed | owed_map[p];
      any_owed_next = any_owed_next | owed_next[p];
    end
  end

  // Several masks can empty in one cycle, so each empty handle sets a flag and
  // the finder feeds them to the release pipeline one at a time.
  assign emptied = (any_owed & ~any_owed_next) | (set_none ? staged_map : '0);

  always_ff @(posedge clk) begin
    if (rst) begin
      owed_map <= '0;
    end else begin
      owed_map <= owed_next;
    end
  end

  // RELEASE BACKLOG
  bnl_bufmgr_finder #(
      .Width (NumCells),
      .WordW (WordW),
      .SpaceW(SpaceW)
  ) u_finder (
      .clk       (clk),
      .rst       (rst),
      .bits      (pending_map),
      .space     (release_space),
      .pick_valid(release_pick),
      .pick_index(release_handle)
  );

  always_comb begin
    pick_map = '0;
    done_map = '0;
    if (release_pick) pick_map[release_handle] = 1'b1;
    if (release_done) done_map[release_done_handle] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      pending_map   <= '0;
      releasing_map <= '0;
    end else begin
      pending_map   <= (pending_map & ~pick_map) | emptied;
      releasing_map <= (releasing_map & ~done_map) | emptied;
    end
  end

  // A committed handle waits one cycle in the request stage before its bits are
  // set, and counts as live there, so the audit never sees it unowned.
  assign live_map = any_owed | releasing_map | staged_map;

endmodule
