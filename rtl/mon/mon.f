+incdir+../include
zm_mon.v
zm_mon_dead.v
zm_mon_span.v
zm_mon_snr.v
zm_mon_ber.v
zm_mon_sqrt.v
zm_mon_cap.v
