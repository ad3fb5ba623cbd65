// Hold, bubble and flush decisions for the D, X, M and W stage registers.
module gs_pipe_ctrl (
    gs_pipe_if.control pipe
);

  // A W redirect empties everything younger, so W never waits while it fires.
  // An X redirect is taken only in the cycle its branch leaves X.
  assign pipe.flush            = pipe.redirect_w;
  assign pipe.hold_w           = pipe.stall_w;
  assign pipe.hold_m           = pipe.stall_w;
  assign pipe.hold_x           = pipe.stall_w || pipe.stall_x;
  assign pipe.hold_d           = pipe.hold_x || pipe.stall_d;
  assign pipe.bubble_m         = pipe.stall_x && !pipe.stall_w;
  assign pipe.redirect_x_taken = pipe.redirect_x && !pipe.hold_x && !pipe.redirect_w;
  assign pipe.bubble_x         = !pipe.hold_x && (pipe.stall_d || pipe.redirect_x);

endmodule
