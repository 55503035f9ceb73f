module trg_slip_decide
  import trg_pkg::*;
  import trg_slip_pkg::*;
#(
    parameter  int LANES    = 256,
    localparam int LOOK     = la_slip(LANES),
    localparam int NSLOT    = nslot(LANES),
    localparam int NPILOT_W = $clog2(NSLOT + 1)
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     valid,
    input  logic                                     restart,
    input  logic                                     blind,
    input  logic [ LOOK-1:0]                         cut,
    input  logic [   LOOK:0][NPILOT_W-1:0]           npilot,
    input  logic [   LOOK:0][   NSLOT-1:0][PH_W-1:0] phase,
    input  logic [   LOOK:0][   NSLOT-1:0]           pass,
    input  logic [NSLOT-1:0][         1:0]           pilot_turn,
    input  logic [NSLOT-1:0][   IDX_W-1:0]           pilot_idx,
    output logic [  NSLOT:0][   REF_W-1:0]           first,
    output logic [  NSLOT:0][   REF_W-1:0]           second,
    output logic [  NSLOT:0]                         none,
    output logic [NSLOT-1:0][         1:0]           offset,
    output logic [NSLOT-1:0]                         slip
);
  // Two pilots before the word, its own, and three after it, in stream order. The third after
  // it judges the right pilot of the open segment when that segment has no left pilot.
  localparam int BEHIND = 2;
  localparam int AHEAD = 3;
  localparam int NSEQ = BEHIND + NSLOT + AHEAD;
  localparam int NLATER = NSLOT + AHEAD;
  localparam int LATER_W = $clog2(NLATER + 1);

  pilot_t [ BEHIND-1:0]           context_pilot;
  logic   [        1:0]           offset_context;
  logic   [        1:0]           offset_start;
  pilot_t [ NLATER-1:0]           later;
  logic   [LATER_W-1:0]           later_count;
  logic                           later_seen;
  logic                           newest_seen;
  pilot_t [   NSEQ-1:0]           seq;
  logic   [   NSEQ-2:0]           apart;
  logic   [   NSEQ-3:0]           apart_two;
  logic   [   NSEQ-1:0]           usable;
  logic   [    NSLOT:0][PH_W-1:0] middle;
  logic   [    NSLOT:0][PH_W-1:0] chosen;
  logic   [    NSLOT:0]           split;
  logic   [  NSLOT-1:0]           in_word;
  logic   [  NSLOT-1:0][     1:0] offset_before;
  pilot_t [ BEHIND-1:0]           context_next;
  logic   [        1:0]           offset_end;

  assign offset_start = restart ? 2'd0 : offset_context;

  // The window moves by one word every clock, so the pilots of words 1 to LOOK - 1 are gathered
  // and registered a clock earlier, as words 2 to LOOK seen from word 1. This keeps the gather
  // off the path to the references. Word 1 and the cut after word 0 are therefore not read.
  if (LOOK > 1) begin : g_later
    pilot_t [ NLATER-1:0] later_next;
    logic   [LATER_W-1:0] later_count_next;
    logic                 later_seen_next;

    always_comb begin
      logic [LATER_W:0] count;
      later_next = '0;
      count = '0;
      later_seen_next = 1'b1;
      for (int ahead = 2; ahead <= LOOK; ahead++) begin
        later_seen_next = later_seen_next & ~cut[ahead-1];
        for (int slot = 0; slot < NSLOT; slot++) begin
          for (int entry = 0; entry < NLATER; entry++) begin
            if (NPILOT_W'(slot) < npilot[ahead] && entry == int'(count) + slot) begin
              later_next[entry] = '{
                  avail: later_seen_next & pass[ahead][slot],
                  phase: phase[ahead][slot]
              };
            end
          end
        end
        if (int'(count) + int'(npilot[ahead]) >= NLATER) count = (LATER_W + 1)'(NLATER);
        else count = count + (LATER_W + 1)'(npilot[ahead]);
      end
      later_count_next = LATER_W'(count);
    end

    always_ff @(posedge clk) begin
      later       <= later_next;
      later_count <= later_count_next;
      later_seen  <= later_seen_next;
    end
  end else begin : g_no_later
    assign later       = '0;
    assign later_count = '0;
    assign later_seen  = 1'b1;
  end

  // the newest word is seen when no cut lies before it
  assign newest_seen = later_seen & ~cut[LOOK-1];

  // A pilot is available when it passes the floor and is seen from this word. The pilots before
  // the word belong to it unless it starts a restart segment.
  always_comb begin
    int count;
    seq = '0;
    for (int back = 0; back < BEHIND; back++) begin
      seq[back] = restart ? '0 : context_pilot[back];
    end
    for (int slot = 0; slot < NSLOT; slot++) begin
      if (NPILOT_W'(slot) < npilot[0]) begin
        seq[BEHIND+slot] = '{avail: pass[0][slot], phase: phase[0][slot]};
      end
    end
    count = BEHIND + int'(npilot[0]);
    for (int index = 0; index < NLATER; index++) begin
      for (int entry = BEHIND; entry < NSEQ; entry++) begin
        if (entry == count + index) seq[entry] = later[index];
      end
    end
    count = count + int'(later_count);
    for (int slot = 0; slot < NSLOT; slot++) begin
      for (int entry = BEHIND; entry < NSEQ; entry++) begin
        if (NPILOT_W'(slot) < npilot[LOOK] && entry == count + slot) begin
          seq[entry] = '{avail: newest_seen & pass[LOOK][slot], phase: phase[LOOK][slot]};
        end
      end
    end
  end

  // A pilot more than pi/4 from both of its judges is left out. The judges are its neighbours,
  // or the two pilots after it when the one before is not available.
  always_comb begin
    for (int entry = 0; entry + 1 < NSEQ; entry++) begin
      apart[entry] = beyond(seq[entry].phase, seq[entry+1].phase, FAR_PHASE);
    end
    for (int entry = 0; entry + 2 < NSEQ; entry++) begin
      apart_two[entry] = beyond(seq[entry].phase, seq[entry+2].phase, FAR_PHASE);
    end
    for (int entry = 0; entry < NSEQ; entry++) begin
      usable[entry] = seq[entry].avail;
      if (entry > 0 && entry + 2 < NSEQ) begin
        if (seq[entry-1].avail) begin
          usable[entry] = seq[entry].avail & ~(seq[entry+1].avail & apart[entry-1] & apart[entry]);
        end else begin
          usable[entry] = seq[entry].avail &
              ~(seq[entry+1].avail & seq[entry+2].avail & apart[entry] & apart_two[entry]);
        end
      end
    end
  end

  // References of each segment from its two pilots, before and from its largest step, entry
  // npilot being the segment open at the end of the word. They differ only where the pilots lie
  // more than 3pi/8 apart. A segment without a usable pilot takes the available pilot before
  // its left one, else the one after its right one, whether usable or not.
  always_comb begin
    for (int entry = 0; entry <= NSLOT; entry++) begin
      pilot_t            outer_left;
      pilot_t            outer_right;
      logic   [PH_W-1:0] left;
      logic   [PH_W-1:0] right;
      logic   [PH_W-1:0] diff;
      outer_left = seq[BEHIND+entry-2];
      outer_right = seq[BEHIND+entry+1];
      left = seq[BEHIND+entry-1].phase;
      right = seq[BEHIND+entry].phase;
      diff = right - left;
      middle[entry] = left + {diff[PH_W-1], diff[PH_W-1:1]};
      split[entry] = usable[BEHIND+entry-1] & usable[BEHIND+entry] &
          beyond(right, left, SPLIT_PHASE);
      if (usable[BEHIND+entry-1] && usable[BEHIND+entry]) chosen[entry] = middle[entry];
      else if (usable[BEHIND+entry-1]) chosen[entry] = left;
      else if (usable[BEHIND+entry]) chosen[entry] = right;
      else if (outer_left.avail) chosen[entry] = outer_left.phase;
      else chosen[entry] = outer_right.phase;
      first[entry] = split[entry] ? left[PH_W-1-:REF_W] : chosen[entry][PH_W-1-:REF_W];
      second[entry] = split[entry] ? right[PH_W-1-:REF_W] : chosen[entry][PH_W-1-:REF_W];
      none[entry] = ~usable[BEHIND+entry-1] & ~usable[BEHIND+entry] & ~outer_left.avail &
          ~outer_right.avail;
    end
  end

  // offset of each pilot of the word and the slips between them
  always_comb begin
    for (int slot = 0; slot < NSLOT; slot++) begin
      in_word[slot] = NPILOT_W'(slot) < npilot[0];
      offset[slot] = none[slot] ? 2'd0 : nearest(second[slot], pilot_idx[slot]) - pilot_turn[slot];
      offset_before[slot] = (slot == 0) ? offset_start : offset[(slot+NSLOT-1)%NSLOT];
      slip[slot] = blind & in_word[slot] & (offset[slot] != offset_before[slot]);
    end
  end

  // context for the next word
  always_comb begin
    offset_end = offset_start;
    for (int slot = 0; slot < NSLOT; slot++) begin
      if (npilot[0] == NPILOT_W'(slot + 1)) offset_end = offset[slot];
    end
    for (int back = 0; back < BEHIND; back++) begin
      context_next[back] = seq[back];
      for (int count = 1; count <= NSLOT; count++) begin
        if (npilot[0] == NPILOT_W'(count)) context_next[back] = seq[back+count];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      context_pilot  <= '0;
      offset_context <= 2'd0;
    end else if (valid) begin
      context_pilot  <= context_next;
      offset_context <= offset_end;
    end
  end
endmodule
