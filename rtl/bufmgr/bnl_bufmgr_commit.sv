// Commit stage: descriptor write, owed mask set and hand-over to the queues.
module bnl_bufmgr_commit
  import bnl_pkg::*;
#(
    parameter int EnqDepth = 4
) (
    input  logic                            clk,
    input  logic                            rst,
    input  logic                            held_off,
           bnl_commit_if.dst                commit,
           bnl_enq_if.src                   enq,
    // COMMIT STAGE
    output logic                            stage_valid,
    output cell_t                           stage_handle,
    output desc_t                           stage_desc,
    output port_mask_t                      stage_owed,
    // HANDLES ON THEIR WAY TO THE QUEUES
    output logic             [EnqDepth-1:0] pending_valid,
    output enqueue_t         [EnqDepth-1:0] pending
);

  localparam int CountW = $clog2(EnqDepth + 1);

  logic     [CountW-1:0] enq_count;
  logic                  enq_empty;
  enqueue_t              enq_head;
  enqueue_t              stage_enq;
  logic                  stage_push;

  // A commit is taken only when the queue hand-over has room for it and for the
  // one already in the stage.
  assign commit.ready = !held_off && ((enq_count + CountW'(stage_valid)) < CountW'(EnqDepth));

  always_ff @(posedge clk) begin
    if (rst) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= commit.valid && commit.ready;
    end
  end

  always_ff @(posedge clk) begin
    if (commit.valid && commit.ready) begin
      stage_handle <= commit.commit.handle;
      stage_desc   <= commit.commit.desc;
      stage_owed   <= commit.commit.owed;
    end
  end

  // QUEUE HAND-OVER
  assign stage_push = stage_valid && (stage_owed != '0);

  always_comb begin
    stage_enq.handle = stage_handle;
    stage_enq.dest = stage_owed;
    stage_enq.tclass = stage_desc.tclass;
    stage_enq.num_cells = stage_desc.num_cells;
  end

  bnl_bufmgr_fifo #(
      .Width($bits(enqueue_t)),
      .Depth(EnqDepth)
  ) u_enq (
      .clk      (clk),
      .rst      (rst),
      .clear    (1'b0),
      .push     (stage_push),
      .push_data(stage_enq),
      .pop      (enq.valid && enq.ready),
      .head     (enq_head),
      .empty    (enq_empty),
      .count    (enq_count),
      .entries  (pending),
      .occupied (pending_valid)
  );

  assign enq.valid = !enq_empty && !held_off;
  assign enq.enq   = enq_head;

endmodule
