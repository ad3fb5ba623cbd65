// Error reports into the safety manager and its controls out.
interface gs_safety_if;
  import gs_pkg::*;

  err_event_t [NUM_UNITS-1:0] event_report;  // one report per unit per cycle
  unit_flags_t                tmr_flag;      // registered replica disagreement per unit
  logic                       core_run;      // boot strap or APB release
  logic                       ctrl_reset;    // controlled reset of the core units
  logic                       quiesce;       // stop fetch, let released stores drain
  logic                       stores_idle;   // no released store or AXI transfer left

  modport safety(input event_report, tmr_flag, stores_idle, output core_run, ctrl_reset, quiesce);
  modport unit(output event_report, tmr_flag, stores_idle, input core_run, ctrl_reset, quiesce);
endinterface
