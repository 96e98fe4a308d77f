module ptg_stream_sink
  import ptg_model_pkg::*;
  import ptg_tb_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic tvalid,
    output logic tready,
    input  logic tlast
);

  ptg_sink_control control;
  int messages;
  int position;
  int stalled;

  initial tready = 1'b0;

  always @(posedge clk) begin
    if (control != null) begin
      if (!rst_n) begin
        messages = 0;
        position = 0;
        stalled = 0;
      end else if (tvalid && tready) begin
        position++;
        if (tlast) begin
          messages++;
          position = 0;
        end
      end
      while (control.stalls.size() > 0 && (control.stalls[0].message < messages ||
             (control.stalls[0].message == messages && control.stalls[0].position < position)))
        void'(control.stalls.pop_front());

      // the stalled beat stays presented for the requested number of cycles
      if (control.stalls.size() > 0 && control.stalls[0].message == messages &&
          control.stalls[0].position == position) begin
        if (tvalid && !tready) stalled++;
        if (stalled >= control.stalls[0].cycles) begin
          void'(control.stalls.pop_front());
          stalled = 0;
          tready <= 1'b1;
        end else begin
          tready <= 1'b0;
        end
      end else begin
        tready <= control.rng.chance(control.ready_percent);
      end
    end
  end

endmodule
