`include "mcf_defs.vh"

// Per-channel descriptor queues of 16 entries in one shared RAM.
// Every entry lives in the RAM, and each channel also keeps a copy of its
// oldest entry in a head register, so the EDF tree sees all heads at once.
// A pop refills the head from the RAM one cycle later, or straight from a
// push of the same cycle when the queue held nothing else.
module mcf_job_queue #(
    parameter NUM_CHANNELS = 16,
    parameter WIDTH        = `MCF_DESC_W
) (
    input wire clk,
    input wire rst_n,

    input wire                      push_valid,
    input wire [`MCF_CHANNEL_W-1:0] push_channel,
    input wire [         WIDTH-1:0] push_data,

    input wire                      pop_valid,
    input wire [`MCF_CHANNEL_W-1:0] pop_channel,

    output wire [      NUM_CHANNELS-1:0] head_valid,
    output wire [NUM_CHANNELS*WIDTH-1:0] head_data,
    output wire [      NUM_CHANNELS-1:0] queue_occupied,
    output wire [      NUM_CHANNELS-1:0] queue_full
);

  localparam ENTRIES = 16;
  localparam POINTER_W = 4;
  localparam COUNT_W = 5;
  localparam INDEX_W = (NUM_CHANNELS <= 2) ? 1 : $clog2(NUM_CHANNELS);
  localparam RAM_DEPTH = NUM_CHANNELS * ENTRIES;
  localparam RAM_ADDRESS_W = (RAM_DEPTH <= 2) ? 1 : $clog2(RAM_DEPTH);

  reg [POINTER_W-1:0] write_pointer_reg[0:NUM_CHANNELS-1];
  reg [POINTER_W-1:0] read_pointer_reg[0:NUM_CHANNELS-1];
  reg [COUNT_W-1:0] count_reg[0:NUM_CHANNELS-1];
  reg [NUM_CHANNELS-1:0] head_valid_reg;
  reg [WIDTH-1:0] head_data_reg[0:NUM_CHANNELS-1];
  reg refill_valid_reg;
  reg [`MCF_CHANNEL_W-1:0] refill_channel_reg;

  wire [WIDTH-1:0] ram_read_data;
  wire [INDEX_W-1:0] push_index = push_channel[INDEX_W-1:0];
  wire [INDEX_W-1:0] pop_index = pop_channel[INDEX_W-1:0];
  wire [RAM_ADDRESS_W-1:0] write_slot = {push_index, write_pointer_reg[push_index]};
  wire [POINTER_W-1:0] next_read_pointer = read_pointer_reg[pop_index] + 1'b1;
  wire [RAM_ADDRESS_W-1:0] read_slot = {pop_index, next_read_pointer};

  // Entries left behind the popped head, not counting a push of this cycle
  wire pop_leaves_entries = (count_reg[pop_index] > 5'd1);
  wire refill_from_ram = pop_valid && pop_leaves_entries;

  mcf_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(RAM_DEPTH)
  ) u_entries (
      .clk          (clk),
      .write_enable (push_valid),
      .write_address(write_slot),
      .write_data   (push_data),
      .read_enable  (refill_from_ram),
      .read_address (read_slot),
      .read_data    (ram_read_data)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      refill_valid_reg   <= 1'b0;
      refill_channel_reg <= {`MCF_CHANNEL_W{1'b0}};
    end else begin
      refill_valid_reg   <= refill_from_ram;
      refill_channel_reg <= pop_channel;
    end
  end

  genvar channel;
  generate
    for (channel = 0; channel < NUM_CHANNELS; channel = channel + 1) begin : g_channel
      wire push_hit = push_valid && (push_channel == channel);
      wire pop_hit = pop_valid && (pop_channel == channel);
      wire refill_hit = refill_valid_reg && (refill_channel_reg == channel);

      // Head load straight from a push when the queue is otherwise empty
      wire push_to_head = push_hit && ((count_reg[channel] == 5'd0) ||
                                       (pop_hit && (count_reg[channel] == 5'd1)));

      always @(posedge clk) begin
        if (!rst_n) begin
          write_pointer_reg[channel] <= {POINTER_W{1'b0}};
          read_pointer_reg[channel]  <= {POINTER_W{1'b0}};
          count_reg[channel]         <= {COUNT_W{1'b0}};
          head_valid_reg[channel]    <= 1'b0;
        end else begin
          if (push_hit) begin
            write_pointer_reg[channel] <= write_pointer_reg[channel] + 1'b1;
          end
          if (pop_hit) begin
            read_pointer_reg[channel] <= read_pointer_reg[channel] + 1'b1;
          end
          count_reg[channel] <= count_reg[channel] + {4'd0, push_hit} - {4'd0, pop_hit};

          if (push_to_head || refill_hit) begin
            head_valid_reg[channel] <= 1'b1;
          end else if (pop_hit) begin
            head_valid_reg[channel] <= 1'b0;
          end
        end
      end

      always @(posedge clk) begin
        if (push_to_head) begin
          head_data_reg[channel] <= push_data;
        end else if (refill_hit) begin
          head_data_reg[channel] <= ram_read_data;
        end
      end

      assign head_valid[channel] = head_valid_reg[channel];
      assign head_data[channel*WIDTH+:WIDTH] = head_data_reg[channel];
      assign queue_occupied[channel] = (count_reg[channel] != {COUNT_W{1'b0}});
      assign queue_full[channel] = (count_reg[channel] == ENTRIES[COUNT_W-1:0]);
    end
  endgenerate

endmodule
