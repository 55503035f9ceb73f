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
    input  logic [ NSLOT-1:0]                    steep,
    output logic [   NSLOT:0][         1:0]      offset_before,
    output logic [   NSLOT:0][         1:0]      offset_after,
    output logic [ NSLOT-1:0]                    accept,
    output logic [ NSLOT-1:0]                    whole,
    output logic [ NSLOT-1:0]                    point
);
  localparam int LEVELS = $clog2(NSLOT + 1);
  localparam int SECOND = (NSLOT > 1) ? 1 : 0;

  function automatic int later_slot(int slot);
    return (slot + 1 < NSLOT) ? slot + 1 : slot;
  endfunction

  function automatic int later_entry(int entry);
    return (entry < NSLOT) ? entry + 1 : entry;
  endfunction

  function automatic int entry_slot(int entry);
    return (entry < NSLOT) ? entry : NSLOT - 1;
  endfunction

  function automatic logic is_steep(logic [STEP_W-1:0] step);
    return step >= STEP_W'(STEP_STEEP);
  endfunction

  typedef struct packed {
    logic       known;
    logic [1:0] value;
  } offset_t;

  logic    [      1:0]          offset_context;
  logic                         armed_context;
  logic    [      1:0]          prior_context;
  logic    [      1:0]          offset_start;
  logic                         armed_start;
  logic    [   LOOK:0]          seen;
  logic                         next_found;
  logic    [      1:0]          next_cand;
  logic                         next_pass;
  logic                         next_seen;
  logic                         rise;
  logic                         next_steep;
  logic                         second_found;
  logic    [      1:0]          second_cand;
  logic                         second_pass;
  logic                         second_seen;
  logic                         chain_seen;
  logic    [NSLOT-1:0]          exists;
  logic    [NSLOT-1:0][    1:0] check_cand;
  logic    [NSLOT-1:0]          check_pass;
  logic    [NSLOT-1:0]          check_seen;
  logic    [NSLOT-1:0]          confirmed;
  logic    [NSLOT-1:0]          taken;
  logic    [NSLOT-1:0]          armed;
  logic    [NSLOT-1:0][    1:0] prior;
  logic                         armed_end;
  logic    [      1:0]          prior_end;
  logic                         next_confirmed;
  logic                         next_whole;
  logic                         next_late;
  offset_t [ LEVELS:0][NSLOT:0] offset_level;
  offset_t [ LEVELS:0][NSLOT:0] prior_level;
  logic    [NSLOT-1:0]          last;
  logic                         last_taken;
  logic    [      1:0]          last_cand;
  logic    [  NSLOT:0][    1:0] offset;

  assign offset_start = restart ? 2'd0 : offset_context;
  assign armed_start = ~restart & armed_context;

  // visibility of the look-ahead words from this one
  assign seen[0] = 1'b1;

  for (genvar ahead = 1; ahead <= LOOK; ahead++) begin : g_seen
    assign seen[ahead] = seen[ahead-1] & ~cut[ahead-1];
  end

  // first pilot after the word, its confirming pilot, and the steps on the way to it
  always_comb begin
    next_found   = 1'b0;
    next_cand    = '0;
    next_pass    = 1'b0;
    next_seen    = 1'b0;
    rise         = 1'b0;
    next_steep   = is_steep(trail);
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
        next_steep = next_steep | is_steep(lead[ahead]);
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
      taken[slot]  = exists[slot] & pass[0][slot];
      if (NPILOT_W'(slot + 1) < npilot[0]) begin
        check_cand[slot] = cand[0][later_slot(slot)];
        check_pass[slot] = pass[0][later_slot(slot)];
        check_seen[slot] = 1'b1;
      end else begin
        check_cand[slot] = next_cand;
        check_pass[slot] = next_pass;
        check_seen[slot] = next_found & next_seen;
      end
      confirmed[slot] = ~check_seen[slot] | ~check_pass[slot] | (check_cand[slot] == cand[0][slot]);
    end
    next_confirmed = ~second_found | ~second_seen | ~second_pass | (second_cand == next_cand);
  end

  // The offset in force after each pilot is the candidate of the last pilot that passed. A
  // second chain leaves out the word's last pilot, so the offset before it needs no selection
  // after the chain.
  always_comb begin
    offset_level[0][0] = '{known: 1'b1, value: offset_start};
    prior_level[0][0]  = '{known: 1'b1, value: (npilot[0] == '0) ? prior_context : offset_start};
    for (int slot = 0; slot < NSLOT; slot++) begin
      offset_level[0][slot+1] = '{known: taken[slot], value: cand[0][slot]};
      prior_level[0][slot+1]  = '{known: taken[slot] & ~last[slot], value: cand[0][slot]};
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
        if (entry >= SPAN && !prior_level[level][entry].known) begin
          prior_level[level+1][entry] = prior_level[level][entry-SPAN];
        end else begin
          prior_level[level+1][entry] = prior_level[level][entry];
        end
      end
    end
  end

  always_comb begin
    for (int entry = 0; entry <= NSLOT; entry++) begin
      offset[entry] = offset_level[LEVELS][entry].value;
    end
    prior_end = prior_level[LEVELS][NSLOT].value;
  end

  // A pilot that slipped without its next pilot agreeing arms the return of the whole next
  // segment to the offset before that slip. Only the pilot just before can have done so, since a
  // pilot followed by one that fails the floor is confirmed.
  always_comb begin
    for (int slot = 0; slot < NSLOT; slot++) begin
      if (slot == 0) begin
        armed[slot] = armed_start;
        prior[slot] = prior_context;
      end else begin
        armed[slot] = taken[slot-1] & (cand[0][slot-1] != offset[slot-1]);
        prior[slot] = offset[slot-1];
      end
      whole[slot]  = taken[slot] & armed[slot] & (cand[0][slot] == prior[slot]) & ~steep[slot];
      point[slot]  = exists[slot] & ~whole[slot] & ~confirmed[slot];
      accept[slot] = blind & taken[slot] & (cand[0][slot] != offset[slot]);
    end
  end

  // the word's last pilot, picked before the chains settle
  always_comb begin
    last_taken = 1'b0;
    last_cand  = '0;
    for (int slot = 0; slot < NSLOT; slot++) begin
      last[slot] = npilot[0] == NPILOT_W'(slot + 1);
      if (last[slot]) begin
        last_taken = taken[slot];
        last_cand  = cand[0][slot];
      end
    end
  end

  always_comb begin
    armed_end = (npilot[0] == '0) ? armed_start : last_taken & (last_cand != prior_end);
    next_whole = next_found & next_seen & next_pass & armed_end & (next_cand == prior_end) &
        ~next_steep;
    next_late = next_found & next_seen & next_pass & (next_whole | (next_confirmed & ~rise));
  end

  // Offsets before and from the slip location of each segment. The lanes past the word's last
  // pilot take the next pilot's offset when they see it and its location is not beyond the word.
  always_comb begin
    for (int entry = 0; entry <= NSLOT; entry++) begin
      if (NPILOT_W'(entry) < npilot[0]) begin
        offset_before[entry] = whole[entry_slot(entry)] ? cand[0][entry_slot(entry)] :
            offset[entry];
        offset_after[entry] = offset[later_entry(entry)];
      end else begin
        offset_before[entry] = next_whole ? next_cand : offset[entry];
        offset_after[entry]  = next_late ? next_cand : offset[entry];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offset_context <= 2'd0;
      armed_context  <= 1'b0;
      prior_context  <= 2'd0;
    end else if (valid) begin
      offset_context <= offset[NSLOT];
      armed_context  <= armed_end & ~cut[0];
      prior_context  <= prior_end;
    end
  end
endmodule
