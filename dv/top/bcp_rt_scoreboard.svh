class bcp_rt_scoreboard;
endclass
