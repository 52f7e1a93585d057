// Proof properties bound into the units for simulation

bind nhn_trk_supply nhn_trk_supply_props u_props (.*);
bind nhn_txn nhn_txn_props u_props (.*);
bind nhn_err_unit nhn_err_unit_props u_props (.*);
bind nhn_ctr_ser nhn_ctr_ser_props u_props (.*);
