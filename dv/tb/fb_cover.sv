module fb_cover
  import fb_pkg::*;
  import fb_tb_pkg::*;
(
  fb_tb_if bus
);
  int unsigned seen[CovCount];

  always @(negedge bus.clk) begin
    #2;
    if (cover_watch != null) cover_watch.step();
  end

  always @(fb_tb_pkg::sf_poke) begin
    if (sf_write && cover_watch != null) begin
      cover_watch.backdoor_write(set_t'(sf_row_sel * NumPipes * BanksPerPipe + sf_bank_sel * NumPipes + sf_pipe_sel));
    end
  end

  always @(posedge bus.clk) seen <= cover_hits;

`define FB_COVER(name, point) \
  name: cover property (@(posedge bus.clk) cover_hits[point] != seen[point]);

  // CROSSINGS
  `FB_COVER(snoop_crosses_dirty_eviction, CovSnoopDirtyEviction)
  `FB_COVER(snoop_crosses_clean_eviction, CovSnoopCleanEviction)
  `FB_COVER(migratory_grant_races_writeback, CovMigratoryRacesWriteback)
  `FB_COVER(upgrade_served_with_data, CovUpgradeWithData)

  // VICTIMS AND BROADCASTS
  `FB_COVER(victim_backinv, CovVictimBackinv)
  `FB_COVER(victim_under_transaction, CovVictimUnderTransaction)
  `FB_COVER(multicast_over_four, CovMulticastOverFour)
  `FB_COVER(broadcast_invalidation, CovBroadcast)
  `FB_COVER(uncorrectable_busy_entry, CovUncorrectableBusyEntry)

  // RECONFIGURATION
  `FB_COVER(way_drain_upgrade_line, CovDrainUpgradeLine)
  `FB_COVER(way_drain_broadcast, CovDrainBroadcast)
  `FB_COVER(way_drain_dirty_data, CovDrainDirtyData)
  `FB_COVER(way_drained, CovWayDrained)
  `FB_COVER(way_enable_waits_power, CovEnableWaitsPower)
  `FB_COVER(offline_monitor_armed, CovOfflineMonitorArmed)
  `FB_COVER(reset_in_traffic, CovResetInTraffic)

  // SNOOPS, RETRIES AND ERRORS
  `FB_COVER(shared_forward, CovSharedForward)
  `FB_COVER(unique_forward, CovUniqueForward)
  `FB_COVER(migratory_grant, CovMigratoryGrant)
  `FB_COVER(request_retried, CovRetry)
  `FB_COVER(credit_granted, CovCreditGrant)
  `FB_COVER(store_excl_failed, CovExclFail)
  `FB_COVER(request_refused, CovRequestRefused)
  `FB_COVER(axi_read_error, CovAxiReadError)
  `FB_COVER(axi_write_error, CovAxiWriteError)
  `FB_COVER(link_disabled_refused, CovLinkDisabled)

  // STASHING
  `FB_COVER(stash_accepted, CovStashAccept)
  `FB_COVER(stash_declined, CovStashDecline)
  `FB_COVER(stash_drop_requester, CovStashDropRequester)
  `FB_COVER(stash_drop_target_offline, CovStashDropTargetOffline)
  `FB_COVER(stash_drop_target_going_offline, CovStashDropTargetGoingOffline)
  `FB_COVER(stash_drop_disabled, CovStashDropDisabled)
  `FB_COVER(stash_drop_entry_sa, CovStashDropSa)
  `FB_COVER(stash_drop_tag_lost, CovStashDropTagLost)
  `FB_COVER(stash_drop_target_named, CovStashDropNamed)
  `FB_COVER(stash_meets_victim, CovStashMeetsVictim)

  // CHAINS
  `FB_COVER(eviction_answered_early, CovEvictionEarly)
  // WRITECLEAN
  `FB_COVER(write_clean_from_unique, CovWriteCleanUnique)
  `FB_COVER(write_clean_from_shared, CovWriteCleanShared)
  `FB_COVER(write_clean_stale, CovWriteCleanStale)
  `FB_COVER(write_clean_tag_lost, CovWriteCleanTagLost)

  // LINK
  // The snoop outcomes are counted at the link pins, the scenarios by the link tests once their checks have passed
  `FB_COVER(link_first_waits, CovLinkFirst)
  `FB_COVER(link_snoop_passes_link_first, CovLinkPassLinkFirst)
  `FB_COVER(link_snoop_passes_evict_clean, CovLinkPassEvictClean)
  `FB_COVER(link_snoop_passes_evict_dirty, CovLinkPassEvictDirty)
  `FB_COVER(link_snoop_crosses_write_clean, CovLinkWriteCleanCrossed)
  `FB_COVER(link_snoop_waits_local_work, CovLinkSnoopWaited)
  `FB_COVER(link_snoop_kept_i, CovLinkSnoopKeptI)
  `FB_COVER(link_snoop_kept_s, CovLinkSnoopKeptS)
  `FB_COVER(link_snoop_kept_e, CovLinkSnoopKeptE)
  `FB_COVER(link_snoop_with_data, CovLinkSnoopData)
  `FB_COVER(link_snoop_forward, CovLinkSnoopForward)
  `FB_COVER(link_stash_offer_declined, CovLinkSnoopStash)
  `FB_COVER(link_snoop_clears_monitor, CovLinkMonitorCleared)
  `FB_COVER(link_map_gateway_request, CovLinkMapRequest)
  `FB_COVER(link_map_local_snoop, CovLinkMapSnoop)
  `FB_COVER(link_uncorrectable_waiting, CovLinkEccWaiting)
  `FB_COVER(gateway_reserve_write_back, CovLinkGatewayReserve)

`undef FB_COVER

  // REQUEST TYPES
  covergroup request_types @(posedge bus.clk iff (bus.rst_n && bus.req_valid));
    opcode: coverpoint bus.req_flit.opcode {
      bins read_shared = {REQ_READ_SHARED};
      bins read_unique = {REQ_READ_UNIQUE};
      bins upgrade = {REQ_UPGRADE};
      bins evict_clean = {REQ_EVICT_CLEAN};
      bins evict_dirty = {REQ_EVICT_DIRTY};
      bins read_once = {REQ_READ_ONCE};
      bins write_unique_full = {REQ_WRITE_UNIQUE_FULL};
      bins write_unique_partial = {REQ_WRITE_UNIQUE_PTL};
      bins clean_shared = {REQ_CLEAN_SHARED};
      bins clean_invalid = {REQ_CLEAN_INVALID};
      bins read_excl = {REQ_READ_EXCL};
      bins store_excl = {REQ_STORE_EXCL};
      bins atomic = {REQ_ATOMIC};
      bins stash_once_shared = {REQ_STASH_ONCE_SHARED};
      bins stash_once_unique = {REQ_STASH_ONCE_UNIQUE};
      bins write_clean = {REQ_WRITE_CLEAN};
    }
  endgroup

  request_types request_types_seen = new();

  // One log line of the points a test reached, for runs that collect no coverage
  final begin
    automatic string line = "";
    automatic cover_point_e point = cover_point_e'(0);
    repeat (CovCount) begin
      if (cover_hits[point] != 0) line = {line, $sformatf(" %s=%0d", point.name(), cover_hits[point])};
      point = point.next();
    end
    $display("COVER:%s", line);
  end
endmodule
