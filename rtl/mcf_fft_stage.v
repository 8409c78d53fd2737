`include "mcf_defs.vh"

// One single-path delay-feedback stage with delay D = 512 >> STAGE, carrying
// both lanes side by side with shared control. A job that needs the stage
// fills the delay line in the first half of every 2D block and combines in the
// second half. A job that does not need it passes through the line as a pure
// delay, or skips the line once the line has held no valid word for D cycles.
// Latency is D + 2 cycles through the line and 2 cycles around it.
module mcf_fft_stage #(
    parameter STAGE = 0
) (
    input wire clk,
    input wire rst_n,

    input wire                  in_valid,
    input wire [           1:0] in_size,
    input wire [           9:0] in_position,
    input wire [`MCF_BIN_W-1:0] in_data0,
    input wire [`MCF_BIN_W-1:0] in_data1,

    output wire                  out_valid,
    output wire [           1:0] out_size,
    output wire [           9:0] out_position,
    output wire [`MCF_BIN_W-1:0] out_data0,
    output wire [`MCF_BIN_W-1:0] out_data1
);

  localparam DELAY = 1 << (9 - STAGE);
  // The butterfly's two registers sit inside the feedback loop, so the line
  // itself is two words shorter than the stage delay.
  localparam LINE_LENGTH = DELAY - 2;
  localparam CAN_BYPASS = (STAGE < 3) ? 1 : 0;
  localparam PAIR_FIRST = (STAGE % 2 == 0) ? 1 : 0;
  localparam CONTROL_W = 1 + 2 + 10;
  localparam LINE_W = CONTROL_W + 2 * `MCF_BIN_W;
  localparam IDLE_W = $clog2(DELAY + 1);

  // Job phase
  wire needed;

  generate
    if (STAGE < 3) begin : g_size_dependent
      localparam [1:0] FIRST_SIZE = 2'd3 - STAGE[1:0];
      assign needed = (in_size >= FIRST_SIZE);
    end else begin : g_always_needed
      assign needed = 1'b1;
    end
  endgenerate

  wire second_half = in_position[9-STAGE];
  wire bypass;
  wire combine = in_valid && needed && second_half;
  wire rotate;

  generate
    if (PAIR_FIRST != 0 && STAGE < 9) begin : g_rotate
      assign rotate = combine && in_position[8-STAGE];
    end else begin : g_no_rotate
      assign rotate = 1'b0;
    end
  endgenerate

  // Skip decision, once per job
  generate
    if (CAN_BYPASS != 0) begin : g_bypass
      wire job_start = in_valid && (in_position == 10'd0);
      reg bypass_reg;
      reg [IDLE_W-1:0] idle_reg;
      wire line_idle = (idle_reg == DELAY[IDLE_W-1:0]);
      wire bypass_now = job_start ? (!needed && line_idle) : bypass_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          bypass_reg <= 1'b0;
          idle_reg   <= DELAY[IDLE_W-1:0];
        end else begin
          if (job_start) begin
            bypass_reg <= !needed && line_idle;
          end
          if (in_valid && !bypass) begin
            idle_reg <= {IDLE_W{1'b0}};
          end else if (!line_idle) begin
            idle_reg <= idle_reg + 1'b1;
          end
        end
      end

      assign bypass = in_valid && bypass_now;
    end else begin : g_no_bypass
      assign bypass = 1'b0;
    end
  endgenerate

  // Delay line read side
  wire                  line_valid;
  wire [           1:0] line_size;
  wire [           9:0] line_position;
  wire [`MCF_BIN_W-1:0] line_data0;
  wire [`MCF_BIN_W-1:0] line_data1;

  // Delay line write side, aligned with the butterfly output
  wire [`MCF_BIN_W-1:0] write_data0;
  wire [`MCF_BIN_W-1:0] write_data1;
  reg  [ CONTROL_W-1:0] write_control_reg[0:1];

  always @(posedge clk) begin
    if (!rst_n) begin
      write_control_reg[0] <= {CONTROL_W{1'b0}};
      write_control_reg[1] <= {CONTROL_W{1'b0}};
    end else begin
      write_control_reg[0] <= {in_valid && !bypass, in_size, in_position};
      write_control_reg[1] <= write_control_reg[0];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // The delay-1 stage keeps its difference inside the butterfly instead.
  wire [LINE_W-1:0] write_word = {write_control_reg[1], write_data1, write_data0};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LINE_W-1:0] line_word;

  generate
    if (DELAY == 1) begin : g_line_input
      // The pair partner is simply the previous input.
      reg [LINE_W-1:0] previous_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          previous_reg[LINE_W-1] <= 1'b0;
        end else begin
          previous_reg[LINE_W-1] <= in_valid;
        end
        previous_reg[LINE_W-2:0] <= {in_size, in_position, in_data1, in_data0};
      end

      assign line_word = previous_reg;
    end else if (DELAY == 2) begin : g_line_direct
      assign line_word = write_word;
    end else if (DELAY < 16) begin : g_line_flops
      reg [LINE_W-1:0] shift_reg[0:LINE_LENGTH-1];
      integer i;

      always @(posedge clk) begin
        shift_reg[0] <= write_word;
        for (i = 1; i < LINE_LENGTH; i = i + 1) begin
          shift_reg[i] <= shift_reg[i-1];
        end
        if (!rst_n) begin
          for (i = 0; i < LINE_LENGTH; i = i + 1) begin
            shift_reg[i][LINE_W-1] <= 1'b0;
          end
        end
      end

      assign line_word = shift_reg[LINE_LENGTH-1];
    end else begin : g_line_ram
      localparam ADDRESS_W = $clog2(LINE_LENGTH);
      localparam [ADDRESS_W-1:0] LAST_ADDRESS = LINE_LENGTH - 1;

      reg  [ADDRESS_W-1:0] write_address_reg;
      reg  [ADDRESS_W-1:0] read_address_reg;
      reg                  primed_reg;
      wire [   LINE_W-1:0] read_word;

      // The line is written every cycle, so after one lap every word holds
      // post-reset control; until then its valid bits are masked.
      always @(posedge clk) begin
        if (!rst_n) begin
          write_address_reg <= {ADDRESS_W{1'b0}};
          read_address_reg  <= {{(ADDRESS_W - 1) {1'b0}}, 1'b1};
          primed_reg        <= 1'b0;
        end else begin
          write_address_reg <= (write_address_reg == LAST_ADDRESS) ? {ADDRESS_W{1'b0}} :
              write_address_reg + 1'b1;
          read_address_reg <= (read_address_reg == LAST_ADDRESS) ? {ADDRESS_W{1'b0}} :
              read_address_reg + 1'b1;
          if (write_address_reg == LAST_ADDRESS) begin
            primed_reg <= 1'b1;
          end
        end
      end

      mcf_ram_1r1w #(
          .WIDTH(LINE_W),
          .DEPTH(LINE_LENGTH)
      ) u_line (
          .clk          (clk),
          .write_enable (1'b1),
          .write_address(write_address_reg),
          .write_data   (write_word),
          .read_enable  (1'b1),
          .read_address (read_address_reg),
          .read_data    (read_word)
      );

      assign line_word = {read_word[LINE_W-1] && primed_reg, read_word[LINE_W-2:0]};
    end
  endgenerate

  assign line_valid    = line_word[LINE_W-1];
  assign line_size     = line_word[LINE_W-2:LINE_W-3];
  assign line_position = line_word[LINE_W-4:2*`MCF_BIN_W];

  // Invalid words enter the butterflies as zero. Line words from before the
  // first job are X at gate level, and the cell models pass that X on through
  // the sum and difference that a filling butterfly does not use.
  assign line_data1    = line_valid ? line_word[2*`MCF_BIN_W-1:`MCF_BIN_W] : {`MCF_BIN_W{1'b0}};
  assign line_data0    = line_valid ? line_word[`MCF_BIN_W-1:0] : {`MCF_BIN_W{1'b0}};
  wire [`MCF_BIN_W-1:0] input_data0 = in_valid ? in_data0 : {`MCF_BIN_W{1'b0}};
  wire [`MCF_BIN_W-1:0] input_data1 = in_valid ? in_data1 : {`MCF_BIN_W{1'b0}};

  // Butterflies
  mcf_fft_butterfly #(
      .HOLD_DIFFERENCE(DELAY == 1)
  ) u_butterfly0 (
      .clk       (clk),
      .in_a      (line_data0),
      .in_b      (input_data0),
      .combine   (combine),
      .rotate    (rotate),
      .pass_b    (bypass),
      .out_data  (out_data0),
      .write_data(write_data0)
  );

  mcf_fft_butterfly #(
      .HOLD_DIFFERENCE(DELAY == 1)
  ) u_butterfly1 (
      .clk       (clk),
      .in_a      (line_data1),
      .in_b      (input_data1),
      .combine   (combine),
      .rotate    (rotate),
      .pass_b    (bypass),
      .out_data  (out_data1),
      .write_data(write_data1)
  );

  // Output control follows the line, or the input when skipping it
  reg [CONTROL_W-1:0] out_control_reg[0:1];

  always @(posedge clk) begin
    if (!rst_n) begin
      out_control_reg[0] <= {CONTROL_W{1'b0}};
      out_control_reg[1] <= {CONTROL_W{1'b0}};
    end else begin
      out_control_reg[0] <= bypass ? {1'b1, in_size, in_position} :
          {line_valid, line_size, line_position};
      out_control_reg[1] <= out_control_reg[0];
    end
  end

  assign out_valid    = out_control_reg[1][CONTROL_W-1];
  assign out_size     = out_control_reg[1][11:10];
  assign out_position = out_control_reg[1][9:0];

endmodule
