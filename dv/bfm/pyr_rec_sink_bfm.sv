module pyr_rec_sink_bfm #(
    parameter int unsigned DataW = 64,
    parameter int unsigned RecordAlign = 16,  // bytes
    parameter int unsigned RecordMaxBytes = 416
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 tvalid,
    output logic                 tready,
    input  logic [    DataW-1:0] tdata,
    input  logic [(DataW/8)-1:0] tkeep,
    input  logic                 tlast
);

  localparam int unsigned BeatBytes = DataW / 8;

  typedef logic [7:0] record_t[];

  // SETTINGS
  int unsigned ready_low_percent = 0;
  bit ready_enable = 1'b1;  // tready held low while clear
  bit quiet_checks = 1'b0;

  // STATUS
  record_t records[$];  // received records, oldest first
  int unsigned records_received = 0;
  longint unsigned beats_received = 0;
  int unsigned partials_dropped = 0;  // records cut by rst_n
  int unsigned errors = 0;
  int unsigned checks = 0;

  logic [7:0] partial[$];

  initial tready = 1'b0;

  function automatic void fault(input string text);
    errors++;
    if (!quiet_checks) $error("record sink: %s", text);
  endfunction

  task automatic pop(output record_t record, output bit found);
    found = records.size() != 0;
    if (found) record = records.pop_front();
  endtask

  task automatic wait_records(input int unsigned count, input int unsigned timeout_cycles,
                              output bit arrived);
    arrived = 1'b0;
    for (int unsigned n = 0; n < timeout_cycles; n++) begin
      if (records.size() >= count) begin
        arrived = 1'b1;
        return;
      end
      @(posedge clk);
    end
    arrived = records.size() >= count;
  endtask

  // RECEIVER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tready <= 1'b0;
      if (partial.size() != 0) partials_dropped++;
      partial.delete();
    end else begin
      if (tvalid && tready) begin
        beats_received++;
        checks++;
        if (tkeep != '1)
          fault($sformatf("tkeep %b on beat %0d of a record", tkeep, partial.size() / BeatBytes));
        for (int b = 0; b < BeatBytes; b++) partial.push_back(tdata[8*b+:8]);
        if (partial.size() > RecordMaxBytes) begin
          fault($sformatf("record longer than %0d bytes without tlast", RecordMaxBytes));
        end
        if (tlast) begin
          record_t record;
          int unsigned length;
          record = new[partial.size()];
          foreach (partial[k]) record[k] = partial[k];
          length = {partial[1], partial[0]};
          checks++;
          if (length != partial.size()) begin
            fault($sformatf("length field %0d, %0d bytes received", length, partial.size()));
          end
          if (partial.size() % RecordAlign != 0) begin
            fault($sformatf(
                  "record of %0d bytes is not a multiple of %0d", partial.size(), RecordAlign));
          end
          records.push_back(record);
          records_received++;
          partial.delete();
        end
      end
      tready <= ready_enable && ($urandom_range(99, 0) >= ready_low_percent);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if ($isunknown(tvalid)) fault("tvalid unknown");
      else if (tvalid && $isunknown({tdata, tkeep, tlast})) fault("payload unknown while tvalid");
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tkeep
  ) && $stable(
      tlast
  ))
  else fault("beat withdrawn or changed before tready");

endmodule
