module comb_load_bfm
  import pyr_pkg::*;
  import comb_tb_pkg::*;
#(
    parameter int unsigned NumAnt = 4
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      regs_dp_clear,
    input  logic                      buf_load_free,
    output logic                      load_buf_wr_en,
    output logic         [  ZAddrW:0] load_buf_wr_addr,
    output ch_iq_t       [NumAnt-1:0] load_buf_wr_data,
    output logic                      load_buf_job_valid,
    input  logic                      buf_load_job_ready,
    output job_desc_t                 load_buf_job_desc,
    output sync_result_t              load_buf_job_sync,
    output chan_result_t              load_buf_job_chan
);

  typedef enum logic [1:0] {
    LoadIdle,
    LoadWrite,
    LoadOffer
  } load_state_e;

  // SETTINGS
  int unsigned write_gap_pct = 0;  // chance of an idle cycle between two writes
  int unsigned write_gap_max = 0;
  int unsigned offer_gap_max = 0;  // idle cycles before the job is offered
  bit shuffle = 1'b0;  // write the words of a burst in random order

  // STATUS
  int queue[$];  // jobs waiting to be loaded
  int unsigned queued = 0;
  int accepted[$];  // jobs the combiner took, oldest first
  longint unsigned accepted_cycle[$];
  int aborted[$];  // jobs cut by a reset before the transfer
  int unsigned aborted_count = 0;
  int current = -1;
  bit busy = 1'b0;
  int unsigned writes = 0;
  int unsigned transfers = 0;
  int unsigned first_writes = 0;  // writes in the first cycle after a reset
  int unsigned first_offers = 0;  // no-burst offers in the first cycle after a reset
  int unsigned free_low_cycles = 0;  // cycles a write waited for buf_load_free
  int unsigned ready_low_cycles = 0;  // cycles the offer waited for buf_load_job_ready
  int unsigned errors = 0;
  int unsigned checks = 0;
  longint unsigned cycle = 0;

  load_state_e state = LoadIdle;
  int unsigned word_count = 0;
  int unsigned gap = 0;
  int order[BurstWords];
  bit in_reset;
  bit was_in_reset = 1'b1;
  bit first_due = 1'b0;
  bit first_offer_due = 1'b0;
  bit offer_taken = 1'b0;

  assign in_reset = !rst_n || regs_dp_clear;

  initial begin
    load_buf_wr_en = 1'b0;
    load_buf_wr_addr = '0;
    load_buf_wr_data = '0;
    load_buf_job_valid = 1'b0;
    load_buf_job_desc = '0;
    load_buf_job_sync = '0;
    load_buf_job_chan = '0;
  end

  function automatic void fault(input string text);
    errors++;
    $error("loader BFM: %s", text);
  endfunction

  task automatic push(input int job);
    queue.push_back(job);
    queued = queue.size();
  endtask

  function automatic bit idle();
    return queue.size() == 0 && state == LoadIdle && !busy;
  endfunction

  function automatic bit writing();
    return state == LoadWrite && word_count > 0;
  endfunction

  task automatic make_order();
    for (int n = 0; n < BurstWords; n++) order[n] = n;
    if (shuffle) begin
      for (int n = BurstWords - 1; n > 0; n--) begin
        int k;
        int t;
        k = $urandom_range(n, 0);
        t = order[n];
        order[n] = order[k];
        order[k] = t;
      end
    end
  endtask

  task automatic drive_word();
    int slot;
    logic [WordW-1:0] word;
    slot = order[word_count];
    word = burst_word[current*BurstWords+slot];
    load_buf_wr_en = 1'b1;
    // Slot 2e + p of the file holds entry e at phase p, which is address {p, e}.
    load_buf_wr_addr = {1'(slot % 2), ZAddrW'(slot / 2)};
    for (int a = 0; a < NumAnt; a++) load_buf_wr_data[a] = ch_iq_t'(word[32*a+:32]);
    word_count++;
    writes++;
  endtask

  task automatic start_offer();
    load_buf_job_valid = 1'b1;
    load_buf_job_desc  = job_desc[current];
    load_buf_job_sync  = job_sync[current];
    load_buf_job_chan  = job_chan[current];
  endtask

  task automatic pop_accepted(output int job, output longint unsigned taken, output bit found);
    found = accepted.size() != 0;
    if (found) begin
      job   = accepted.pop_front();
      taken = accepted_cycle.pop_front();
    end
  endtask

  // MONITOR
  // A transfer is taken at the rising edge; the driver moves on at the next falling edge.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!in_reset) begin
      if (load_buf_wr_en) begin
        checks++;
        if (buf_load_free !== 1'b1) fault("wrote the buffer while buf_load_free was low");
      end
      if (first_offer_due) begin
        checks++;
        if (buf_load_job_ready !== 1'b1) begin
          fault($sformatf("no-burst job %0d not taken in the first cycle after reset", current));
        end
      end
      first_offer_due = 1'b0;
      if (load_buf_job_valid && buf_load_job_ready === 1'b1) begin
        accepted.push_back(current);
        accepted_cycle.push_back(cycle);
        transfers++;
        offer_taken = 1'b1;
        busy = 1'b0;
      end else if (load_buf_job_valid) begin
        ready_low_cycles++;
      end
    end
  end

  // DRIVER
  always @(negedge clk) begin
    load_buf_wr_en = 1'b0;
    if (in_reset) begin
      if (busy && current >= 0) begin
        aborted.push_back(current);
        aborted_count++;
      end
      busy = 1'b0;
      current = -1;
      state = LoadIdle;
      load_buf_job_valid = 1'b0;
      offer_taken = 1'b0;
      first_offer_due = 1'b0;
      was_in_reset = 1'b1;
    end else begin
      first_due = was_in_reset;
      was_in_reset = 1'b0;
      if (state == LoadOffer && offer_taken) begin
        offer_taken = 1'b0;
        load_buf_job_valid = 1'b0;
        current = -1;
        state = LoadIdle;
      end
      if (state == LoadIdle && queue.size() > 0) begin
        current = queue.pop_front();
        queued = queue.size();
        busy = 1'b1;
        word_count = 0;
        make_order();
        gap   = first_due ? 0 : $urandom_range(write_gap_max, 0);
        state = job_sync[current].no_burst ? LoadOffer : LoadWrite;
        if (state == LoadOffer) gap = first_due ? 0 : $urandom_range(offer_gap_max, 0);
      end
      case (state)
        LoadWrite: begin
          if (gap > 0) begin
            gap--;
          end else if (buf_load_free !== 1'b1) begin
            free_low_cycles++;
            if (first_due) begin
              checks++;
              fault("buf_load_free low in the first cycle after reset");
            end
          end else begin
            if (first_due) first_writes++;
            drive_word();
            if (word_count == BurstWords) begin
              state = LoadOffer;
              gap   = $urandom_range(offer_gap_max, 0);
            end else if ($urandom_range(99, 0) < write_gap_pct) begin
              gap = $urandom_range(write_gap_max, 1);
            end
          end
        end
        LoadOffer: begin
          if (!load_buf_job_valid) begin
            if (gap > 0) begin
              gap--;
            end else begin
              if (first_due) begin
                first_offers++;
                first_offer_due = 1'b1;
              end
              start_offer();
            end
          end
        end
        default: ;
      endcase
    end
  end

endmodule
