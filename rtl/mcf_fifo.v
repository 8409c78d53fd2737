// Synchronous FIFO in flops with first-word fall-through output
module mcf_fifo #(
    parameter WIDTH   = 8,
    parameter DEPTH   = 4,
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input wire clk,
    input wire rst_n,

    input  wire             push_valid,
    output wire             push_ready,
    input  wire [WIDTH-1:0] push_data,

    output wire             pop_valid,
    input  wire             pop_ready,
    output wire [WIDTH-1:0] pop_data,

    output wire [COUNT_W-1:0] count
);

  localparam POINTER_W = (DEPTH <= 2) ? 1 : $clog2(DEPTH);

  reg [WIDTH-1:0] storage[0:DEPTH-1];
  reg [POINTER_W-1:0] read_pointer_reg;
  reg [POINTER_W-1:0] write_pointer_reg;
  reg [COUNT_W-1:0] count_reg;

  wire push_fire = push_valid && push_ready;
  wire pop_fire = pop_valid && pop_ready;

  assign push_ready = (count_reg != DEPTH[COUNT_W-1:0]);
  assign pop_valid  = (count_reg != {COUNT_W{1'b0}});
  assign pop_data   = storage[read_pointer_reg];
  assign count      = count_reg;

  function [POINTER_W-1:0] advance;
    input [POINTER_W-1:0] pointer;
    begin
      if (pointer == DEPTH[POINTER_W-1:0] - 1'b1) begin
        advance = {POINTER_W{1'b0}};
      end else begin
        advance = pointer + 1'b1;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (push_fire) begin
      storage[write_pointer_reg] <= push_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_pointer_reg  <= {POINTER_W{1'b0}};
      write_pointer_reg <= {POINTER_W{1'b0}};
      count_reg         <= {COUNT_W{1'b0}};
    end else begin
      if (push_fire) begin
        write_pointer_reg <= advance(write_pointer_reg);
      end
      if (pop_fire) begin
        read_pointer_reg <= advance(read_pointer_reg);
      end
      case ({
        push_fire, pop_fire
      })
        2'b10:   count_reg <= count_reg + 1'b1;
        2'b01:   count_reg <= count_reg - 1'b1;
        default: count_reg <= count_reg;
      endcase
    end
  end

endmodule
