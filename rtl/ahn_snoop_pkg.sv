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
    logic     first;
    logic     second;
  } snoop_rsp_t;

  // A job as the collector opens it, one cycle after it is taken
  typedef struct packed {
    id_t      id;
    rn_mask_t targets;
    logic     has_data;
    logic     stash_valid;
    rn_t      stash_rn;
    line_t    line;
  } snoop_open_t;

endpackage
