module ptg_stream_driver
  import ptg_tb_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  longint       cycle,
    output logic         tvalid,
    input  logic         tready,
    output logic [63:0]  tdata,
    output logic [ 7:0]  tkeep,
    output logic         tlast,
    output logic [ 5:0]  tuser
);

  ptg_stream_port port;
  ptg_stimulus current;
  int beat;
  int idle_left;
  int gap_left;
  longint last_first_beat = -100;

  initial begin
    tvalid = 1'b0;
    tdata = '0;
    tkeep = '0;
    tlast = 1'b0;
    tuser = '0;
  end

  always @(posedge clk) begin
    if (port != null) begin
      // a message cut by reset is dropped, one waiting for its start cycle is kept
      if (port.drop || (!rst_n && beat > 0)) current = null;
      port.drop = 1'b0;
      if (rst_n && tvalid && tready && current != null) begin
        if (beat == 0) begin
          current.c0 = cycle;
          last_first_beat = cycle;
          port.started.push_back(current);
        end
        beat++;
        if (beat == current.beats()) current = null;
        else gap_left = current.gap_before(beat);
      end

      if (current == null && port.queue.size() > 0) begin
        current = port.queue.pop_front();
        beat = 0;
        idle_left = current.idle_before;
        gap_left = 0;
      end
      port.active = current != null;

      if (current == null) begin
        tvalid <= 1'b0;
      end else if (beat == 0 && (idle_left > 0 || cycle + 1 < current.start_cycle ||
                                 cycle + 1 < last_first_beat + port.min_spacing)) begin
        tvalid <= 1'b0;
        if (idle_left > 0) idle_left--;
      end else if (beat > 0 && gap_left > 0) begin
        tvalid <= 1'b0;
        gap_left--;
      end else begin
        tvalid <= 1'b1;
        tdata <= current.beat_data(beat);
        tkeep <= current.beat_keep(beat);
        tlast <= beat == current.beats() - 1;
        tuser <= current.beat_user(beat);
      end
    end
  end

endmodule
