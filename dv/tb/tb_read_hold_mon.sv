// ============================================================================
// tb_read_hold_mon.sv : read clients holding data back at alc_dma
// ============================================================================

module tb_read_hold_mon
  import alc_pkg::*;
#(
  parameter  int unsigned NUM_CLIENTS  = ALC_NUM_CLIENTS,
  parameter  int unsigned MAX_READS    = ALC_MAX_RD_OUT,
  parameter  int unsigned CLIENT_SLOTS = 16,
  localparam int unsigned NumSlots     = MAX_READS + CLIENT_SLOTS
) (
  input logic                           clk_i,
  input logic                           rst_ni,
  input logic         [NUM_CLIENTS-1:0] rd_req_valid_i,
  input logic         [NUM_CLIENTS-1:0] rd_req_ready_i,
  input logic         [NUM_CLIENTS-1:0] rd_valid_i,
  input logic         [NUM_CLIENTS-1:0] rd_ready_i,
  input alc_rd_beat_t [NUM_CLIENTS-1:0] rd_beat_i,
  input logic                           arvalid_i,
  input logic                           arready_i,
  input logic         [   ALC_ID_W-1:0] arid_i,
  input logic                           rvalid_i,
  input logic                           rready_i,
  input logic         [   ALC_ID_W-1:0] rid_i,
  input logic                           rlast_i,
  input logic         [   NumSlots-1:0] slot_busy_i
);

  // ==========================================================================
  // Counts per client
  // ==========================================================================

  bit                       enabled;
  int                       bursts            [  NUM_CLIENTS];
  int                       reads             [  NUM_CLIENTS];
  int                       hold_run          [  NUM_CLIENTS];
  longint                   hold_cycles       [  NUM_CLIENTS];

  // run totals
  longint                   cycles;
  longint                   histogram         [NUM_CLIENTS+1];
  int                       max_holding;
  longint                   max_holding_cycle;
  logic   [NUM_CLIENTS-1:0] max_holding_set;
  int                       max_run;
  int                       max_run_client;
  int                       max_hold_bursts;
  int                       max_held_slots;
  int                       max_held_reads;
  longint                   short_cycles;
  int                       short_run;
  int                       short_longest;
  longint                   all_slots_cycles;
  longint                   all_reads_cycles;
  longint                   full_cycles;
  longint                   refused_full;
  longint                   refused_held;
  int                       all_slots_run;
  int                       all_slots_longest;
  int                       mismatches;

  initial begin
    enabled = $test$plusargs("READ_HOLD");
    cycles  = 0;
    foreach (histogram[k]) histogram[k] = 0;
    foreach (hold_cycles[c]) hold_cycles[c] = 0;
    max_holding       = 0;
    max_holding_cycle = 0;
    max_holding_set   = '0;
    max_run           = 0;
    max_run_client    = 0;
    max_hold_bursts   = 0;
    max_held_slots    = 0;
    max_held_reads    = 0;
    short_cycles      = 0;
    short_run         = 0;
    short_longest     = 0;
    all_slots_cycles  = 0;
    all_reads_cycles  = 0;
    full_cycles       = 0;
    refused_full      = 0;
    refused_held      = 0;
    all_slots_run     = 0;
    all_slots_longest = 0;
    mismatches        = 0;
  end

  // ==========================================================================
  // Sampling
  // ==========================================================================

  // A burst holds its reorder slot from its request until its last beat is
  // offered, so a last beat that waits at the port holds no slot.
  always @(posedge clk_i) begin
    if (enabled && !rst_ni) begin
      foreach (bursts[c]) begin
        bursts[c]   = 0;
        reads[c]    = 0;
        hold_run[c] = 0;
      end
      all_slots_run = 0;
      short_run     = 0;
    end else if (enabled) begin
      int holding;
      int held_slots;
      int held_reads;
      int busy_slots;
      logic [NUM_CLIENTS-1:0] holding_set;

      holding     = 0;
      held_slots  = 0;
      held_reads  = 0;
      busy_slots  = 0;
      holding_set = '0;
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        int slots;
        slots = bursts[c] - int'(rd_valid_i[c] && rd_beat_i[c].last);
        busy_slots += slots;
        if (rd_valid_i[c] && !rd_ready_i[c]) begin
          holding++;
          holding_set[c] = 1'b1;
          held_slots += slots;
          held_reads += reads[c];
          hold_cycles[c]++;
          hold_run[c]++;
          if (hold_run[c] > max_run) begin
            max_run        = hold_run[c];
            max_run_client = c;
          end
          if (bursts[c] > max_hold_bursts) max_hold_bursts = bursts[c];
        end else begin
          hold_run[c] = 0;
        end
      end

      // port count against the slot table
      if (busy_slots != $countones(slot_busy_i)) begin
        mismatches++;
        if (mismatches == 1) begin
          tb_pkg::tb_error($sformatf(
                           "read hold monitor counts %0d busy slots, alc_dma_rd %0d",
                           busy_slots,
                           $countones(
                             slot_busy_i
                           )
                           ));
        end
      end

      cycles++;
      histogram[holding]++;
      if (holding > max_holding) begin
        max_holding       = holding;
        max_holding_cycle = tb_pkg::now_cycle();
        max_holding_set   = holding_set;
      end
      if (held_slots > max_held_slots) max_held_slots = held_slots;
      if (held_reads > max_held_reads) max_held_reads = held_reads;
      if (NumSlots - held_slots < MAX_READS) begin
        short_cycles++;
        short_run++;
        if (short_run > short_longest) short_longest = short_run;
      end else begin
        short_run = 0;
      end
      if (held_reads == MAX_READS) all_reads_cycles++;

      if (held_slots == NumSlots) begin
        all_slots_cycles++;
        all_slots_run++;
        if (all_slots_run > all_slots_longest) all_slots_longest = all_slots_run;
      end else begin
        all_slots_run = 0;
      end

      if (busy_slots == NumSlots) begin
        full_cycles++;
        if ((rd_req_valid_i & ~rd_req_ready_i & ~holding_set) != '0) begin
          refused_full++;
          if (held_slots == NumSlots) refused_held++;
        end
      end

      // bursts at the port and reads on the bus
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        if (rd_req_valid_i[c] && rd_req_ready_i[c]) bursts[c]++;
        if (rd_valid_i[c] && rd_ready_i[c] && rd_beat_i[c].last) bursts[c]--;
      end
      if (arvalid_i && arready_i) reads[int'(arid_i)]++;
      if (rvalid_i && rready_i && rlast_i) reads[int'(rid_i)]--;
    end
  end

  // ==========================================================================
  // Summary
  // ==========================================================================

  final begin
    if (enabled) begin
      string spread;
      string clients;
      string text;
      int    ever;

      // A ternary of two string literals prints an empty one as a space.
      spread = $sformatf("%0d", histogram[0]);
      for (int k = 1; k <= max_holding; k++) begin
        spread = {spread, $sformatf(" %0d", histogram[k])};
      end
      clients = "";
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        if (max_holding_set[c]) begin
          if (clients.len() != 0) clients = {clients, " "};
          clients = {clients, $sformatf("%0d", c)};
        end
      end
      if (clients.len() == 0) clients = "none";
      ever = 0;
      foreach (hold_cycles[c]) ever += int'(hold_cycles[c] != 0);

      text = $sformatf(
        "PERF read hold: %0d cycles, at most %0d of %0d clients holding at once",
        cycles,
        max_holding,
        NUM_CLIENTS
      );
      text = {text, $sformatf(" (first at cycle %0d, clients %s),", max_holding_cycle, clients)};
      text = {text, $sformatf(" cycles with 0 to %0d holding: %s,", max_holding, spread)};
      text = {
        text,
        $sformatf(" %0d clients held at some time (client 0 for %0d cycles),", ever, hold_cycles[0])
      };
      text = {text, $sformatf(" longest hold %0d cycles (client %0d),", max_run, max_run_client)};
      text = {text, $sformatf(" holders had up to %0d bursts,", max_hold_bursts)};
      text = {
        text,
        $sformatf(
          " up to %0d of %0d slots and %0d of %0d reads held,",
          max_held_slots,
          NumSlots,
          max_held_reads,
          MAX_READS
        )
      };
      text = {
        text,
        $sformatf(" %0d cycles leaving the others fewer than %0d slots", short_cycles, MAX_READS)
      };
      text = {text, $sformatf(" (longest run %0d),", short_longest)};
      text = {
        text,
        $sformatf(
          " %0d with every slot held (longest run %0d),", all_slots_cycles, all_slots_longest
        )
      };
      text = {text, $sformatf(" %0d with every read held,", all_reads_cycles)};
      text = {
        text,
        $sformatf(
          " %0d with every slot busy, %0d of them refusing another client",
          full_cycles,
          refused_full
        )
      };
      text = {text, $sformatf(" (%0d with every slot held)", refused_held)};
      tb_pkg::tb_info(text);
    end
  end

endmodule
