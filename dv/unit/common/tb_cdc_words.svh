// ============================================================================
// tb_cdc_words.svh : numbered words across a crossing, lost only at resets
// ============================================================================

typedef struct {
  int unsigned seq_number;
  bit          may_lose;
} entry_t;

entry_t      expected   [$];
realtime     lose_until = 0;
int unsigned accepted = 0;
int unsigned delivered = 0;
int unsigned dropped = 0;
int unsigned errors = 0;

function automatic logic [WIDTH-1:0] word_of(input int unsigned seq_number);
  return {seq_number[15:0], seq_number[15:0] ^ WORD_CHECK};
endfunction

function automatic void reset_started();
  foreach (expected[index]) expected[index].may_lose = 1'b1;
  if ($realtime + loss_margin() > lose_until) lose_until = $realtime + loss_margin();
endfunction

// Words that a reset may have lost are skipped up to the one received
function automatic void receive_word(input logic [WIDTH-1:0] data);
  int unsigned seq_number;
  seq_number = int'(data[31:16]);
  if (data[15:0] != (data[31:16] ^ WORD_CHECK)) begin
    $error("%s: corrupt word %h", TB_NAME, data);
    errors++;
  end
  while (expected.size() != 0 && expected[0].seq_number[15:0] != seq_number[15:0] &&
         expected[0].may_lose) begin
    void'(expected.pop_front());
    dropped++;
  end
  if (expected.size() == 0 || expected[0].seq_number[15:0] != seq_number[15:0]) begin
    $error("%s: word %0d out of order, repeated or unexpected", TB_NAME, seq_number);
    errors++;
  end else begin
    void'(expected.pop_front());
    delivered++;
  end
endfunction

// Verdict once the crossing is drained
task automatic finish_run(input int unsigned first_resets, input int unsigned second_resets);
  foreach (expected[index]) begin
    if (!expected[index].may_lose) begin
      $error("%s: word %0d never delivered", TB_NAME, expected[index].seq_number);
      errors++;
    end
  end
  $display("%s: %0d accepted, %0d delivered, %0d dropped at resets, %0d + %0d resets", TB_NAME,
           accepted, delivered, dropped + expected.size(), first_resets, second_resets);
  if (delivered < WORDS / 2) begin
    $error("%s: only %0d words delivered", TB_NAME, delivered);
    errors++;
  end
  if (errors != 0) begin
    $fatal(1, "%s: FAIL with %0d errors", TB_NAME, errors);
  end
  $display("%s: PASS", TB_NAME);
  $finish;
endtask
