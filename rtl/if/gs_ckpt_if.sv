// Checkpoint unit to writeback, store buffer, decode and CSR unit.
interface gs_ckpt_if;
  import gs_pkg::*;

  // Commit stream from W
  logic      commit;             // an instruction commits at this edge
  logic      commit_rd_we;
  reg_addr_t commit_rd;
  word_t     commit_rd_data;
  logic      commit_close;       // it ends its interval (device store, side-effecting CSR write)
  logic      commit_dev_load;    // it is a device load issuing now: reserve its journal slot
  reg_addr_t commit_dev_rd;
  logic      close_req;          // W holds an instruction that waits for quiesced
  snapshot_t arch_state;         // state after every commit so far, from the CSR unit

  // Status
  logic      journal_full;       // W must not commit
  logic      quiesced;           // no open commits and no closed interval pending
  seq_t      open_seq;           // interval of a store committing now

  // Store buffer
  logic      release_valid;      // interval release_seq has committed
  seq_t      release_seq;
  logic      discard;            // drop every entry not yet released
  logic      sb_full;            // buffer full: close the open interval

  // Device load return into the reserved slot
  logic      dev_ret_valid;
  word_t     dev_ret_data;
  logic      dev_slot_committed; // its entry has reached the checkpoint bank

  // Rollback
  logic      rollback_req;       // W: instruction with an uncorrectable error flag
  logic      rollback;           // rollback starts at this edge
  snapshot_t target;             // restored state, valid with rollback
  logic      restore_busy;       // register copy in progress: decode holds

  modport checkpoint(
      input commit, commit_rd_we, commit_rd, commit_rd_data, commit_close, commit_dev_load,
      input commit_dev_rd, close_req, arch_state,
      output journal_full, quiesced, open_seq,
      output release_valid, release_seq, discard,
      input sb_full,
      input dev_ret_valid, dev_ret_data,
      output dev_slot_committed,
      input rollback_req,
      output rollback, target, restore_busy
  );
  modport writeback(
      output commit, commit_rd_we, commit_rd, commit_rd_data, commit_close, commit_dev_load,
      output commit_dev_rd, close_req, arch_state,
      input journal_full, quiesced,
      output rollback_req,
      input rollback, target, restore_busy
  );
  modport store_buffer(
      input open_seq, release_valid, release_seq, discard, quiesced, rollback, commit_dev_rd,
      output sb_full, dev_ret_valid, dev_ret_data,
      input dev_slot_committed
  );
  modport decode(input restore_busy, rollback);
endinterface
