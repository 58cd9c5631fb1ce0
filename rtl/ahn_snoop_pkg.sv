// Snoop engine internal types
package ahn_snoop_pkg;

  import ahn_pkg::*;

  // A snoop response as seen by the collector
  typedef struct packed {
    logic     valid;
    logic     id_ok;
    id_t      id;
    logic     rn_ok;
    rn_t      rn;
    txn_t     txn_id;
    node_t    src_id;
    resp_e    resp;
    resp_e    fwd_state;
    resperr_e resp_err;
    logic     fwded;
    logic     data_pull;
    logic     beat;
    logic     beat_ok;
    logic     beat_full;
    logic     buffered;
  } snoop_rsp_t;

endpackage
