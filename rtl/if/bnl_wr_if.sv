// Parsed frame words from the ingress arbiter to the line writers.
interface bnl_wr_if;
  import bnl_pkg::*;

  logic valid;
  port_e source;
  logic [DataW-1:0] data;
  logic [BytesW-1:0] bytes;
  logic first;
  logic last;
  logic drop;  // on the last word: frame in error, release its cells
  parse_t parse;  // on the last word
  ts_t ingress_time;  // on the last word
  port_mask_t dest_mask;  // on the last word, host frames only
  port_mask_t room;  // per source: the gather buffer takes one more word
  logic records_high;  // record queue at or above the host hold level

  modport src(
      output valid,
      output source,
      output data,
      output bytes,
      output first,
      output last,
      output drop,
      output parse,
      output ingress_time,
      output dest_mask,
      input room,
      input records_high
  );
  modport dst(
      input valid,
      input source,
      input data,
      input bytes,
      input first,
      input last,
      input drop,
      input parse,
      input ingress_time,
      input dest_mask,
      output room,
      output records_high
  );
endinterface
