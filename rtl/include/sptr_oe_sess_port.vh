// Order-entry engine: a session index widened to the 4-bit session field of the unit ports

// Included inside a module that has the parameter SESS_AW.
function [3:0] sess_port;
  input [SESS_AW-1:0] sess;
  begin
    sess_port = 4'd0;
    sess_port[SESS_AW-1:0] = sess;
  end
endfunction
