// Host interface to command processor

interface pgn_host_cmd_if;
  import pgn_pkg::*;

  logic                                         enable;
  logic    [               1:0][AXI_ADDR_W-1:0] ring_base;
  logic    [               1:0][          16:0] ring_size;
  logic    [               1:0][          15:0] ring_head;
  logic    [               1:0][          15:0] ring_tail;
  logic    [               1:0]                 ring_advance;
  logic    [    AXI_ADDR_W-1:0]                 cq_base;
  logic    [              16:0]                 cq_size;
  logic    [              15:0]                 cq_prod;
  logic    [              15:0]                 cq_cons;
  logic                                         cq_push;
  logic                                         errlog_valid;
  logic                                         errlog_ready;
  errlog_t                                      errlog;
  logic                                         busy;
  logic    [              31:0]                 generation;
  logic    [       EPOCH_W-1:0]                 epoch;
  logic                                         graph_event;
  logic                                         job_event;
  logic    [BARRIER_LEAD_W-1:0]                 barrier_lead;

  modport host(
      output enable,
      output ring_base,
      output ring_size,
      output ring_head,
      output ring_tail,
      input ring_advance,
      output cq_base,
      output cq_size,
      output cq_prod,
      output cq_cons,
      input cq_push,
      input errlog_valid,
      output errlog_ready,
      input errlog,
      input busy,
      input generation,
      input epoch,
      input graph_event,
      input job_event,
      output barrier_lead
  );

  modport command(
      input enable,
      input ring_base,
      input ring_size,
      input ring_head,
      input ring_tail,
      output ring_advance,
      input cq_base,
      input cq_size,
      input cq_prod,
      input cq_cons,
      output cq_push,
      output errlog_valid,
      input errlog_ready,
      output errlog,
      output busy,
      output generation,
      output epoch,
      output graph_event,
      output job_event,
      input barrier_lead
  );

  modport monitor(
      input enable,
      input ring_base,
      input ring_size,
      input ring_head,
      input ring_tail,
      input ring_advance,
      input cq_base,
      input cq_size,
      input cq_prod,
      input cq_cons,
      input cq_push,
      input errlog_valid,
      input errlog_ready,
      input errlog,
      input busy,
      input generation,
      input epoch,
      input graph_event,
      input job_event,
      input barrier_lead
  );
endinterface
