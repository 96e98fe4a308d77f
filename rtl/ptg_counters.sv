module ptg_counters
  import ptg_pkg::*;
#(
    parameter int COUNTER_WORDS = 64
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              counter_clear,
    input  logic                                              cancel_built,
           ptg_verdict_if.sink                                verdict,
           ptg_report_event_if.sink                           report_event,
    output logic                    [COUNTER_WORDS-1:0][31:0] counter_words
);

  typedef logic [11:0] address_t;

  // counter offsets, each a word of the counter page
  localparam address_t OffsetVerdictCount = 12'h100;
  localparam address_t OffsetCancelsGenerated = 12'h180;
  localparam address_t OffsetReportsInvalid = 12'h184;
  localparam address_t OffsetReportsUnknown = 12'h188;
  localparam address_t OffsetReportsByKind = 12'h1A0;

  localparam int VerdictWord = int'(OffsetVerdictCount[7:2]);
  localparam int CancelsGeneratedWord = int'(OffsetCancelsGenerated[7:2]);
  localparam int ReportsInvalidWord = int'(OffsetReportsInvalid[7:2]);
  localparam int ReportsUnknownWord = int'(OffsetReportsUnknown[7:2]);
  localparam int ReportsByKindWord = int'(OffsetReportsByKind[7:2]);

  // COUNTER_CLEAR reaches each counter through its own registered copy, a cycle after the write.
  // The counter then restarts from the increment of that cycle, so the events counted are the
  // same as for a clear in the write cycle.
  localparam int ClearVerdict = 0;
  localparam int ClearReportsInvalid = NUM_REASONS;
  localparam int ClearReportsUnknown = NUM_REASONS + 1;
  localparam int ClearReportsByKind = NUM_REASONS + 2;
  localparam int ClearCancels = ClearReportsByKind + NUM_REPORT_KINDS;
  localparam int ClearCopies = ClearCancels + 1;

  logic [ClearCopies-1:0] clear_copy;

  (* keep *)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_copy <= '0;
    end else begin
      clear_copy <= {ClearCopies{counter_clear}};
    end
  end

  // event strobes
  logic [NUM_REASONS-1:0] verdict_hit;
  logic report_invalid_hit;
  logic report_unknown_hit;
  logic [NUM_REPORT_KINDS-1:0] report_kind_hit;
  logic cancel_built_hit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verdict_hit        <= '0;
      report_invalid_hit <= 1'b0;
      report_unknown_hit <= 1'b0;
      report_kind_hit    <= '0;
      cancel_built_hit   <= 1'b0;
    end else begin
      for (int r = 0; r < NUM_REASONS; r++) begin
        verdict_hit[r] <= verdict.valid && verdict.reason == reason_e'(r);
      end
      report_invalid_hit <= report_event.invalid;
      report_unknown_hit <= report_event.unknown;
      for (int k = 0; k < NUM_REPORT_KINDS; k++) begin
        report_kind_hit[k] <= report_event.extracted && int'(report_event.kind) == k;
      end
      cancel_built_hit <= cancel_built;
    end
  end

  // counters, each with a base of zero in the cycle of its clear copy
  logic [31:0] verdict_count[NUM_REASONS];
  logic [31:0] reports_invalid;
  logic [31:0] reports_unknown;
  logic [31:0] reports_by_kind[NUM_REPORT_KINDS];
  logic [31:0] cancels_generated;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < NUM_REASONS; r++) begin
        verdict_count[r] <= '0;
      end
      reports_invalid <= '0;
      reports_unknown <= '0;
      for (int k = 0; k < NUM_REPORT_KINDS; k++) begin
        reports_by_kind[k] <= '0;
      end
      cancels_generated <= '0;
    end else begin
      for (int r = 0; r < NUM_REASONS; r++) begin
        verdict_count[r] <= (clear_copy[ClearVerdict+r] ? '0 : verdict_count[r])
            + 32'(verdict_hit[r]);
      end
      reports_invalid <= (clear_copy[ClearReportsInvalid] ? '0 : reports_invalid)
          + 32'(report_invalid_hit);
      reports_unknown <= (clear_copy[ClearReportsUnknown] ? '0 : reports_unknown)
          + 32'(report_unknown_hit);
      for (int k = 0; k < NUM_REPORT_KINDS; k++) begin
        reports_by_kind[k] <= (clear_copy[ClearReportsByKind+k] ? '0 : reports_by_kind[k])
            + 32'(report_kind_hit[k]);
      end
      cancels_generated <= (clear_copy[ClearCancels] ? '0 : cancels_generated)
          + 32'(cancel_built_hit);
    end
  end

  // counter page, unlisted words read as zero
  always_comb begin
    counter_words = '0;
    for (int r = 0; r < NUM_REASONS; r++) begin
      counter_words[VerdictWord+r] = verdict_count[r];
    end
    counter_words[CancelsGeneratedWord] = cancels_generated;
    counter_words[ReportsInvalidWord]   = reports_invalid;
    counter_words[ReportsUnknownWord]   = reports_unknown;
    for (int k = 0; k < NUM_REPORT_KINDS; k++) begin
      counter_words[ReportsByKindWord+k] = reports_by_kind[k];
    end
  end

endmodule
