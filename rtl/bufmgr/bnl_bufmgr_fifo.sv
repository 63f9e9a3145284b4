// Small flop FIFO with every entry visible for hazard checks.
module bnl_bufmgr_fifo #(
    parameter  int Width  = 8,
    parameter  int Depth  = 4,
    localparam int PtrW   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int CountW = $clog2(Depth + 1)
) (
    input  logic                         clk,
    input  logic                         rst,
    input  logic                         clear,
    input  logic                         push,
    input  logic [ Width-1:0]            push_data,
    input  logic                         pop,
    output logic [ Width-1:0]            head,
    output logic                         empty,
    output logic [CountW-1:0]            count,
    output logic [ Depth-1:0][Width-1:0] entries,
    output logic [ Depth-1:0]            occupied
);

  logic [PtrW-1:0] write_ptr;
  logic [PtrW-1:0] read_ptr;
  logic do_push;
  logic do_pop;
  logic [CountW-1:0] count_pushed;
  logic [CountW-1:0] count_popped;

  assign empty = (count == '0);
  assign do_push = push && !clear;
  assign do_pop = pop && !empty && !clear;
  assign head = entries[read_ptr];

  // The pop of the cell prefetch comes late, so it only picks between two counts.
  assign count_pushed = count + CountW'(do_push);
  assign count_popped = count_pushed - 1'b1;

  // POINTERS AND OCCUPANCY
  always_ff @(posedge clk) begin
    if (rst || clear) begin
      write_ptr <= '0;
      read_ptr <= '0;
      count <= '0;
      occupied <= '0;
    end else begin
      if (do_push) begin
        write_ptr <= (write_ptr == PtrW'(Depth - 1)) ? '0 : write_ptr + 1'b1;
      end
      if (do_pop) begin
        read_ptr <= (read_ptr == PtrW'(Depth - 1)) ? '0 : read_ptr + 1'b1;
      end
      count <= do_pop ? count_popped : count_pushed;
      for (int i = 0; i < Depth; i++) begin
        if (do_push && write_ptr == PtrW'(i)) begin
          occupied[i] <= 1'b1;
        end else if (do_pop && read_ptr == PtrW'(i)) begin
          occupied[i] <= 1'b0;
        end
      end
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (do_push) begin
      entries[write_ptr] <= push_data;
    end
  end

endmodule
