// Job broadcast of programs, tables, epoch and failed slots

interface pgn_job_if;
  import pgn_pkg::*;

  logic                                  load_valid;
  logic                                  load_slot;
  logic [   JOB_WORD_W-1:0]              load_index;
  logic [       WORD_W-1:0]              load_data;
  logic [PROGRAM_SLOTS-1:0][EPOCH_W-1:0] slot_epoch;
  logic [      EPOCH_W-1:0]              epoch;
  logic                                  epoch_start;
  logic [PROGRAM_SLOTS-1:0]              slot_failed;

  modport command(
      output load_valid,
      output load_slot,
      output load_index,
      output load_data,
      output slot_epoch,
      output epoch,
      output epoch_start,
      output slot_failed
  );

  modport listener(
      input load_valid,
      input load_slot,
      input load_index,
      input load_data,
      input slot_epoch,
      input epoch,
      input epoch_start,
      input slot_failed
  );

  modport monitor(
      input load_valid,
      input load_slot,
      input load_index,
      input load_data,
      input slot_epoch,
      input epoch,
      input epoch_start,
      input slot_failed
  );
endinterface
