// Tag pipe to data bank: one op a cycle entering D1.
interface scn_data_pipe_if;
  import scn_pkg::*;

  logic         valid;
  data_op_t     op;
  tag_payload_t meta;  // tag entry after this op, answered by DopMeta
  logic         scrub;  // patrol check: no response, written back only when a word was corrected

  modport tag(output valid, output op, output meta, output scrub);
  modport data(input valid, input op, input meta, input scrub);
  modport monitor(input valid, input op, input meta, input scrub);
endinterface
