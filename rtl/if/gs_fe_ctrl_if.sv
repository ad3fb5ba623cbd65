// Redirects and predictor training into the front end.
interface gs_fe_ctrl_if;
  import gs_pkg::*;

  // Redirect, already prioritized (W over X)
  logic                 redirect_valid;
  word_t                redirect_pc;
  logic                 redirect_from_x;
  logic [BP_META_W-1:0] redirect_bp_meta;  // meta of the redirecting branch

  // Predictor training from X, one resolved control transfer per cycle
  logic                 update_valid;
  word_t                update_pc;
  word_t                update_target;
  logic                 update_taken;
  bp_kind_e             update_kind;
  logic                 update_compressed;
  logic [BP_META_W-1:0] update_bp_meta;

  // Fetch is held by a controlled reset or the boot strap
  logic                 fetch_enable;

  // Nothing left in the front end that can still reach D
  logic                 empty;

  modport pipe(output redirect_valid, redirect_pc, redirect_from_x, redirect_bp_meta);
  modport execute(
      output update_valid, update_pc, update_target, update_taken, update_kind,
      output update_compressed, update_bp_meta
  );
  modport safety(output fetch_enable);
  modport frontend(
      input redirect_valid, redirect_pc, redirect_from_x, redirect_bp_meta,
      input update_valid, update_pc, update_target, update_taken, update_kind,
      input update_compressed, update_bp_meta, fetch_enable,
      output empty
  );
endinterface
