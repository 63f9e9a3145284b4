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

  typedef enum logic [1:0] {
    RECOVER_IDLE,
    RECOVER_CLEAR,
    RECOVER_ACK
  } recover_state_e;

  recover_state_e                              recover_state;
  logic           [   PortW-1:0]               recover_port;
  logic           [   PortW-1:0]               request_port;
  logic           [NumCells-1:0]               keep;
  logic           [NumPorts-1:0][NumCells-1:0] owed_next;
  logic           [NumCells-1:0]               set_map;
  logic           [NumCells-1:0]               zero_set_map;
  logic           [NumCells-1:0]               any_owed;
  logic           [NumCells-1:0]               any_owed_next;
  logic           [NumCells-1:0]               emptied;
  logic           [NumCells-1:0]               pending_map;
  logic           [NumCells-1:0]               pick_map;
  logic           [NumCells-1:0]               done_map;

  // RECOVERY SEQUENCE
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
    keep = '0;
    for (int h = 0; h < 2; h++) begin
      if (reader_hold_valid[recover_port][h]) keep[reader_hold_handle[recover_port][h]] = 1'b1;
    end
    if (deq_pop[recover_port]) keep[deq_handle[recover_port]] = 1'b1;
    for (int e = 0; e < EnqDepth; e++) begin
      if (pending_valid[e] && pending[e].dest[recover_port]) keep[pending[e].handle] = 1'b1;
    end
  end

  // OWED MASKS
  always_comb begin
    set_map = '0;
    zero_set_map = '0;
    if (set_valid) begin
      set_map[set_handle] = 1'b1;
      zero_set_map[set_handle] = (set_mask == '0);
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      owed_next[p] = owed_map[p];
      if (reader_clear_valid[p]) owed_next[p][reader_clear_handle[p]] = 1'b0;
      if (flush_clear_valid[p]) owed_next[p][flush_clear_handle[p]] = 1'b0;
      if (recover_state == RECOVER_CLEAR && recover_port == PortW'(p)) begin
        owed_next[p] = owed_next[p] & keep;
      end
      if (set_mask[p]) owed_next[p] = owed_next[p] | set_map;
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
  assign emptied = (any_owed & ~any_owed_next) | zero_set_map;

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

  assign live_map = any_owed | releasing_map;

endmodule
