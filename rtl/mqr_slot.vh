// entry of a per-carrier field; a one-carrier build reads entry 0 for every
// index, so that no read passes the end of the field
function [`MQR_CARRIER_W-1:0] carrier_slot;
  input integer count;
  input [`MQR_CARRIER_W-1:0] carrier;
  carrier_slot = (count > 1) ? carrier : {`MQR_CARRIER_W{1'b0}};
endfunction
