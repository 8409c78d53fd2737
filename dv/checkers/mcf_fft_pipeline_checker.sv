// Assertions of the FFT pipeline: input framing, job FIFO, output records and tags
/* verilator lint_off UNUSEDSIGNAL */
// The checker reads only the job and bin fields that it checks.
module mcf_fft_pipeline_checker (
    input logic clk,
    input logic rst_n,

    input logic         rotated_valid,
    input logic         rotated_first,
    input logic         rotated_last,
    input logic [ 10:0] rotated_index,
    input logic [128:0] rotated_job,

    input logic         result_valid,
    input logic         result_first,
    input logic         result_last,
    input logic [  9:0] result_index,
    input logic [ 79:0] result_data,
    input logic [128:0] result_job,

    input logic       job_push,
    input logic       job_pop,
    input logic       job_push_ready,
    input logic       job_pop_valid,
    input logic [4:0] job_count
);

  // Assertions start with the first reset, because the simulator may see a
  // clock edge before it with every flop at a random value
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  wire off = !rst_n || !reset_seen;

  function automatic logic [9:0] reverse_bits(input logic [9:0] value, input logic [1:0] size);
    logic [9:0] reversed;
    for (int i = 0; i < 10; i++) reversed[i] = value[9-i];
    return reversed >> (2'd3 - size);
  endfunction

  // Input framing
  logic input_open;
  logic [10:0] input_count;
  wire [1:0] input_size = rotated_job[12:11];
  wire [10:0] input_words = 11'd128 << input_size;
  wire [10:0] input_quarter = 11'd64 << input_size;
  wire [10:0] expected_index = input_count[0] ? (input_count >> 1) + input_quarter :
      (input_count >> 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_open  <= 1'b0;
      input_count <= '0;
    end else if (rotated_valid) begin
      input_open  <= !rotated_last;
      input_count <= rotated_last ? '0 : input_count + 1'b1;
    end
  end

  input_first_opens_job :
  assert property (@(posedge clk) disable iff (off) rotated_valid |-> rotated_first == !input_open);

  input_contiguous :
  assert property (@(posedge clk) disable iff (off)
      rotated_valid && !rotated_last |=> rotated_valid);

  input_feeder_order :
  assert property (@(posedge clk) disable iff (off)
      rotated_valid |-> rotated_index == expected_index);

  input_last_at_size :
  assert property (@(posedge clk) disable iff (off)
      rotated_valid |-> rotated_last == (input_count == input_words - 1'b1));

  // Jobs in flight
  job_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (off) job_push |-> job_push_ready);

  job_known_for_output :
  assert property (@(posedge clk) disable iff (off) result_valid |-> job_pop_valid);

  job_pop_only_at_last :
  assert property (@(posedge clk) disable iff (off) job_pop |-> result_valid && result_last);

  // Output records
  logic output_open;
  logic [9:0] output_count;
  wire [1:0] output_size = result_job[12:11];
  wire [9:0] output_last_count = 10'h3ff >> (2'd3 - output_size);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      output_open  <= 1'b0;
      output_count <= '0;
    end else if (result_valid) begin
      output_open  <= !result_last;
      output_count <= result_last ? '0 : output_count + 1'b1;
    end
  end

  output_first_opens_record :
  assert property (@(posedge clk) disable iff (off) result_valid |-> result_first == !output_open);

  output_last_at_size :
  assert property (@(posedge clk) disable iff (off)
      result_valid |-> result_last == (output_count == output_last_count));

  output_bit_reversed :
  assert property (@(posedge clk) disable iff (off) result_valid |-> result_index == reverse_bits(
      output_count, output_size
  ));

  output_no_flag_without_valid :
  assert property (@(posedge clk) disable iff (off)
      !result_valid |-> !result_first && !result_last);

  // A bin can reach log2(N) + 1 bits above the input scale, and no more.
  output_tags_in_range :
  assert property (@(posedge clk) disable iff (off)
      result_valid |-> result_data[39:36] <= 4'd9 + {2'b00, output_size} &&
          result_data[79:76] <= 4'd9 + {2'b00, output_size});

  // Jobs leave in input order, so the head of the FIFO is always the oldest
  // job that has not finished.
  output_within_jobs_in_flight :
  assert property (@(posedge clk) disable iff (off) result_valid |-> job_count != 5'd0);

endmodule

/* verilator lint_on UNUSEDSIGNAL */

bind mcf_fft_pipeline mcf_fft_pipeline_checker u_checker (.*);
