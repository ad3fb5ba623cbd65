// Error reports into the safety manager and its core controls out.
interface gs_safety_if;
  import gs_pkg::*;

  unit_events_t [NUM_UNITS-1:0] event_report;  // up to EVENT_SLOTS reports per unit per cycle
  unit_flags_t                  tmr_flag;      // registered replica disagreement per unit
  logic                         stores_idle;   // quiesced: nothing released or owed is left
  logic                         core_quiet;    // fetch stopped, nothing can commit or drain this cycle
  logic                         init_done;     // power-on TCM initialization finished
  logic                         core_run;      // fetch enable of the core
  logic                         quiesce;       // stop fetch and commit, drain released stores
  logic                         ctrl_reset;    // controlled reset of the core units

  modport safety(input event_report, tmr_flag, stores_idle, core_quiet, init_done, output core_run, quiesce, ctrl_reset);
  modport unit(output event_report, tmr_flag, stores_idle, core_quiet, init_done, input core_run, quiesce, ctrl_reset);
endinterface
