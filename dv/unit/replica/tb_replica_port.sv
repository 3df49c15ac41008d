// ============================================================================
// tb_replica_port.sv : replica code-memory reads against the port share
// ============================================================================

module tb_replica_port #(
    parameter int SPAN = 128
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic load,
    input logic load_slot,
    input logic load_slewed,
    input logic issued,
    input logic read_slot
);
  timeunit 1ns; timeprecision 1ps;

  // ==========================================================================
  // Limit
  // ==========================================================================

  // Loads take at most one port cycle in four and a spectrum build 1.6%.
  // The two engines of the default build share the rest, which leaves one
  // engine 47 reads in any 128 cycles.
  int share_reads = 47;

  initial begin
    void'($value$plusargs("port_share_reads=%d", share_reads));
  end

  // ==========================================================================
  // Counts
  // ==========================================================================

  int     job_reads         [   2];
  bit     job_slewed        [   2];
  bit     job_open          [   2];
  int     plain_jobs = 0;
  int     plain_total = 0;
  int     plain_max = 0;
  int     slewed_jobs = 0;
  int     slewed_total = 0;
  int     slewed_max = 0;
  int     span_reads = 0;
  int     span_max = 0;
  longint reads = 0;
  longint cycles = 0;
  bit     recent            [SPAN];
  int     recent_index = 0;
  bit     over_share = 1'b0;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      job_open[0] = 1'b0;
      job_open[1] = 1'b0;
    end else begin
      cycles++;
      span_reads -= int'(recent[recent_index]);
      recent[recent_index] = issued;
      span_reads += int'(issued);
      recent_index = (recent_index + 1) % SPAN;
      if (span_reads > span_max) span_max = span_reads;
      if ((span_reads > share_reads) && !over_share) begin
        $error("tb_replica_port: %0d code-memory reads in %0d cycles, share %0d", span_reads, SPAN,
               share_reads);
      end
      over_share = (span_reads > share_reads);

      if (issued) begin
        reads++;
        job_reads[read_slot]++;
      end

      // A slot's reads run from its load to the next, prefetch included
      if (load) begin
        if (job_open[load_slot]) begin
          if (job_slewed[load_slot]) begin
            slewed_jobs++;
            slewed_total += job_reads[load_slot];
            if (job_reads[load_slot] > slewed_max) slewed_max = job_reads[load_slot];
          end else begin
            plain_jobs++;
            plain_total += job_reads[load_slot];
            if (job_reads[load_slot] > plain_max) plain_max = job_reads[load_slot];
          end
        end
        job_reads[load_slot]  = 0;
        job_slewed[load_slot] = load_slewed;
        job_open[load_slot]   = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Report
  // ==========================================================================

  final begin
    $display(
        "tb_replica_port: %0d jobs without a slew, mean %0.2f, max %0d reads; %0d slewed jobs, mean %0.2f, max %0d reads",
        plain_jobs, (plain_jobs > 0) ? real'(plain_total) / plain_jobs : 0.0, plain_max,
        slewed_jobs, (slewed_jobs > 0) ? real'(slewed_total) / slewed_jobs : 0.0, slewed_max);
    $display(
        "tb_replica_port: at most %0d reads in %0d cycles (%0.1f%% of the port, share %0d), %0d reads in %0d cycles overall",
        span_max, SPAN, 100.0 * span_max / SPAN, share_reads, reads, cycles);
    if (slewed_jobs == 0 || plain_jobs == 0) begin
      $error("tb_replica_port: no job of each kind measured");
    end
  end

endmodule

bind kg_replica tb_replica_port port_monitor (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (clear),
    .load       (load),
    .load_slot  (load_slot),
    .load_slewed(load_slewed),
    .issued     (issued),
    .read_slot  (grant_index[REQUESTER_W-1])
);
