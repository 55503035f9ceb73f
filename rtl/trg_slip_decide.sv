module trg_slip_decide
  import trg_pkg::*;
  import trg_slip_pkg::*;
#(
    parameter  int LANES    = 256,
    localparam int LOOK     = la_slip(LANES),
    localparam int NSLOT    = nslot(LANES),
    localparam int NPILOT_W = $clog2(NSLOT + 1)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 valid,
    input  logic                                 restart,
    input  logic                                 blind,
    input  logic [  LOOK-1:0]                    cut,
    input  logic [    LOOK:0][NPILOT_W-1:0]      npilot,
    input  logic [    LOOK:0][   NSLOT-1:0][1:0] cand,
    input  logic [    LOOK:0][   NSLOT-1:0]      pass,
    input  logic [    LOOK:1][  STEP_W-1:0]      lead,
    input  logic [STEP_W-1:0]                    trail,
    output logic [   NSLOT:0][         1:0]      offset_before,
    output logic [   NSLOT:0][         1:0]      offset_after,
    output logic [ NSLOT-1:0]                    accept
);
  localparam int LEVELS = $clog2(NSLOT + 1);
  localparam int SECOND = (NSLOT > 1) ? 1 : 0;

  function automatic int later_slot(int slot);
    return (slot + 1 < NSLOT) ? slot + 1 : slot;
  endfunction

  function automatic int later_entry(int entry);
    return (entry < NSLOT) ? entry + 1 : entry;
  endfunction

  typedef struct packed {
    logic       known;
    logic [1:0] value;
  } offset_t;

  logic    [      1:0]          offset_context;
  logic    [      1:0]          offset_start;
  logic    [   LOOK:0]          seen;
  logic                         next_found;
  logic    [      1:0]          next_cand;
  logic                         next_pass;
  logic                         next_seen;
  logic                         rise;
  logic                         second_found;
  logic    [      1:0]          second_cand;
  logic                         second_pass;
  logic                         second_seen;
  logic                         chain_seen;
  logic    [NSLOT-1:0]          exists;
  logic    [NSLOT-1:0][    1:0] check_cand;
  logic    [NSLOT-1:0]          check_pass;
  logic    [NSLOT-1:0]          check_seen;
  logic    [NSLOT-1:0]          decided;
  logic                         next_decided;
  offset_t [ LEVELS:0][NSLOT:0] offset_level;
  logic    [      1:0]          next_offset;

  assign offset_start = restart ? 2'd0 : offset_context;

  // visibility of the look-ahead words from this one
  assign seen[0] = 1'b1;

  for (genvar ahead = 1; ahead <= LOOK; ahead++) begin : g_seen
    assign seen[ahead] = seen[ahead-1] & ~cut[ahead-1];
  end

  // first pilot after the word, its confirming pilot, and whether any step on
  // the way to it beats the largest step of the word's open segment
  always_comb begin
    next_found   = 1'b0;
    next_cand    = '0;
    next_pass    = 1'b0;
    next_seen    = 1'b0;
    rise         = 1'b0;
    second_found = 1'b0;
    second_cand  = '0;
    second_pass  = 1'b0;
    second_seen  = 1'b0;
    chain_seen   = 1'b1;
    for (int ahead = 1; ahead <= LOOK; ahead++) begin
      if (next_found && !second_found) begin
        chain_seen = chain_seen & ~cut[ahead-1];
        if (npilot[ahead] != '0) begin
          second_found = 1'b1;
          second_cand  = cand[ahead][0];
          second_pass  = pass[ahead][0];
          second_seen  = chain_seen;
        end
      end
      if (!next_found) begin
        rise = rise | (lead[ahead] > trail);
        if (npilot[ahead] != '0) begin
          next_found = 1'b1;
          next_cand  = cand[ahead][0];
          next_pass  = pass[ahead][0];
          next_seen  = seen[ahead];
          if (NSLOT > 1 && npilot[ahead] > NPILOT_W'(1)) begin
            second_found = 1'b1;
            second_cand  = cand[ahead][SECOND];
            second_pass  = pass[ahead][SECOND];
            second_seen  = 1'b1;
          end
        end
      end
    end
  end

  // checks of the word's pilots, each against the pilot after it
  always_comb begin
    for (int slot = 0; slot < NSLOT; slot++) begin
      exists[slot] = NPILOT_W'(slot) < npilot[0];
      if (NPILOT_W'(slot + 1) < npilot[0]) begin
        check_cand[slot] = cand[0][later_slot(slot)];
        check_pass[slot] = pass[0][later_slot(slot)];
        check_seen[slot] = 1'b1;
      end else begin
        check_cand[slot] = next_cand;
        check_pass[slot] = next_pass;
        check_seen[slot] = next_found & next_seen;
      end
      decided[slot] = exists[slot] & pass[0][slot] &
          (~check_seen[slot] | ~check_pass[slot] | (check_cand[slot] == cand[0][slot]));
    end
    next_decided = next_pass & (~second_found | ~second_seen | ~second_pass |
                                (second_cand == next_cand));
  end

  // offset after each pilot is the candidate of the last decided pilot
  always_comb begin
    offset_level[0][0] = '{known: 1'b1, value: offset_start};
    for (int slot = 0; slot < NSLOT; slot++) begin
      offset_level[0][slot+1] = '{known: decided[slot], value: cand[0][slot]};
    end
  end

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int SPAN = 1 << level;

    always_comb begin
      for (int entry = 0; entry <= NSLOT; entry++) begin
        if (entry >= SPAN && !offset_level[level][entry].known) begin
          offset_level[level+1][entry] = offset_level[level][entry-SPAN];
        end else begin
          offset_level[level+1][entry] = offset_level[level][entry];
        end
      end
    end
  end

  always_comb begin
    for (int entry = 0; entry <= NSLOT; entry++) begin
      offset_before[entry] = offset_level[LEVELS][entry].value;
    end
  end

  // offset from a slip location on, which past the word's last pilot is the
  // next pilot's when that pilot is seen and its location is not beyond the word
  always_comb begin
    next_offset = next_decided ? next_cand : offset_before[NSLOT];
    for (int entry = 0; entry <= NSLOT; entry++) begin
      if (NPILOT_W'(entry) < npilot[0]) offset_after[entry] = offset_before[later_entry(entry)];
      else if (next_found && next_seen && !rise) offset_after[entry] = next_offset;
      else offset_after[entry] = offset_before[entry];
    end
    for (int slot = 0; slot < NSLOT; slot++) begin
      accept[slot] = blind & decided[slot] & (cand[0][slot] != offset_before[slot]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offset_context <= 2'd0;
    end else if (valid) begin
      offset_context <= offset_before[NSLOT];
    end
  end
endmodule
