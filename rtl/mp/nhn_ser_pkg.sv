// Counter serializer types

package nhn_ser_pkg;

  import nhn_pkg::*;
  import nhn_mp_pkg::*;

  // Counter answer of the metadata, with the operation it belongs to, before
  // the page lock sorts it. incr: an increment, else a read. overflow: the
  // increment found its minor at the maximum. zero: a read found minor 0.
  typedef struct packed {
    md_tag_t    tag;
    logic       incr;
    line_addr_t line;
    keyid_t     keyid;
    port_idx_t  port;
    mp_tag_t    up_tag;
    major_t     major;
    minor_t     minor;
    logic       fail;
    logic       overflow;
    logic       zero;
  } ser_answer_t;

endpackage
