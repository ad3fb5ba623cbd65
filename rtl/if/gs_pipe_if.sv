// Stall requests into the pipeline control and its hold and flush decisions.
interface gs_pipe_if;
  import gs_pkg::*;

  // Requests
  logic  stall_d;        // decode hazard or restore in progress
  logic  stall_x;        // divider running or DTCM port refused
  logic  stall_w;        // W waits (only while W holds a live instruction)
  logic  redirect_x;     // X resolved a misprediction
  word_t redirect_x_pc;
  logic  redirect_w;     // trap, mret, fence.i, rollback
  word_t redirect_w_pc;

  // Decisions, per stage register
  logic  hold_d;         // D keeps its instruction
  logic  hold_x;
  logic  hold_m;
  logic  hold_w;
  logic  bubble_x;       // X loads a bubble instead of D
  logic  bubble_m;       // M loads a bubble instead of X
  logic  flush;          // W redirect: D, X, M and W empty at this edge
  logic  redirect_x_taken;  // X redirect accepted this cycle

  modport control(
      input stall_d, stall_x, stall_w, redirect_x, redirect_x_pc, redirect_w, redirect_w_pc,
      output hold_d, hold_x, hold_m, hold_w, bubble_x, bubble_m, flush, redirect_x_taken
  );
  modport stage(
      input hold_d, hold_x, hold_m, hold_w, bubble_x, bubble_m, flush, redirect_x_taken
  );
endinterface
