// Counter events of the datapath units, each a one-cycle pulse with its carrier.
interface rdm_ra_evt_if;
  import rdm_ra_pkg::*;

  // frame collector
  logic                            drop_valid;  // a frame was dropped whole
  logic          [      CAR_W-1:0] drop_car;
  frame_status_e                   drop_status;  // CUT, DROPPED, SHORT or RETUNE
  logic          [FRAME_NUM_W-1:0] drop_number;
  logic                            store_sat_valid;  // a stored sample saturated
  logic          [      CAR_W-1:0] store_sat_car;

  // acceptor
  logic                     accept_valid;  // a burst was judged
  logic         [CAR_W-1:0] accept_car;
  acc_outcome_e             accept_outcome;

  // canceller
  logic             cancel_valid;  // one replica was subtracted
  logic [CAR_W-1:0] cancel_car;
  logic             sub_sat_valid;  // a subtraction saturated
  logic [CAR_W-1:0] sub_sat_car;

  modport fcol(
      output drop_valid,
      output drop_car,
      output drop_status,
      output drop_number,
      output store_sat_valid,
      output store_sat_car
  );
  modport acc(output accept_valid, output accept_car, output accept_outcome);
  modport can(output cancel_valid, output cancel_car, output sub_sat_valid, output sub_sat_car);
  modport ctrl(
      input drop_valid,
      input drop_car,
      input drop_status,
      input drop_number,
      input store_sat_valid,
      input store_sat_car,
      input accept_valid,
      input accept_car,
      input accept_outcome,
      input cancel_valid,
      input cancel_car,
      input sub_sat_valid,
      input sub_sat_car
  );
endinterface
