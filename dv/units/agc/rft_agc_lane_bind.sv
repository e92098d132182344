// Binds the checkers of the front end, gain and tentative detector
bind rft_fe rft_chk_fe #(.TRACKS_PER_LANE(TRACKS_PER_LANE)) u_chk_fe (.*);
bind rft_agc rft_chk_agc #(.TRACKS_PER_LANE(TRACKS_PER_LANE)) u_chk_agc (.*);
bind rft_tdet rft_chk_tdet #(.TRACKS_PER_LANE(TRACKS_PER_LANE)) u_chk_tdet (.*);
