// Event counter package

package nhn_evt_pkg;

  // Counters
  localparam int unsigned NumEvents = 29;
  localparam int unsigned EvtIdxW = $clog2(NumEvents);
  localparam int unsigned EvtCtrW = 32;

  // Largest count of one event in one cycle is six, one per port
  localparam int unsigned EvtIncW = 3;

  typedef logic [EvtIdxW-1:0] evt_idx_t;
  typedef logic [EvtCtrW-1:0] evt_ctr_t;
  typedef logic [EvtIncW-1:0] evt_inc_t;

  // Event indices
  localparam int unsigned EvtReqAccepted = 0;
  localparam int unsigned EvtRetry = 6;
  localparam int unsigned EvtCreditGrant = 12;
  localparam int unsigned EvtSnoop = 13;
  localparam int unsigned EvtForward = 14;
  localparam int unsigned EvtMemRead = 15;
  localparam int unsigned EvtMemWrite = 16;
  localparam int unsigned EvtMdRead = 17;
  localparam int unsigned EvtMdWrite = 18;
  localparam int unsigned EvtMdHit = 19;
  localparam int unsigned EvtMdMiss = 20;
  localparam int unsigned EvtMdWriteback = 21;
  localparam int unsigned EvtWalk = 22;
  localparam int unsigned EvtCtrIncr = 23;
  localparam int unsigned EvtReencrypt = 24;
  localparam int unsigned EvtDataMacFail = 25;
  localparam int unsigned EvtTreeMacFail = 26;
  localparam int unsigned EvtPoison = 27;
  localparam int unsigned EvtRecovery = 28;

  // Events of the metadata subsystem, in the order of its event output
  localparam int unsigned NumMdEvents = 4;

  // Count the set bits of up to seven flags
  localparam int unsigned MaxFlags = (1 << EvtIncW) - 1;

  function automatic evt_inc_t count_ones(logic [MaxFlags-1:0] bits);
    evt_inc_t count;
    count = '0;
    for (int unsigned i = 0; i < MaxFlags; i++) begin
      count = count + evt_inc_t'(bits[i]);
    end
    return count;
  endfunction

endpackage
