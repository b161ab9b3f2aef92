// Engine sequencer definitions

package pgn_seq_pkg;

  // Life of a wave context
  typedef enum logic [2:0] {
    CTX_FREE,
    CTX_LOAD,
    CTX_QUEUED,
    CTX_COMPUTE,
    CTX_WB_WAIT,
    CTX_DRAIN,
    CTX_RETIRE
  } context_state_e;

endpackage
