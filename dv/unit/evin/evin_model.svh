// =============================================================================
// evin_model.svh : reference model of the event intake
// =============================================================================

typedef enum int {
  CLASS_RESERVED,
  CLASS_FEEDBACK,
  CLASS_DISABLED,
  CLASS_SECURE,
  CLASS_ACCESS
} ev_class_e;

localparam int unsigned NUM_CLASSES = 5;
localparam int unsigned SKID_DEPTH = 16;

class evin_model;

  bit                     ready;
  longint unsigned        accepted;
  wry_pkg::wry_event_t    skid         [$];
  wry_pkg::wry_pmu_evin_t pmu;
  bit                     drop_pending;

  // Results of the last clock edge
  bit                     last_accept;
  ev_class_e              last_class;
  wry_pkg::wry_event_t    last_event;
  bit                     last_drop;

  function new();
    reset();
  endfunction

  function void reset();
    ready        = 1'b0;
    accepted     = 0;
    skid.delete();
    pmu          = '0;
    drop_pending = 1'b0;
    last_accept  = 1'b0;
    last_drop    = 1'b0;
  endfunction

  static function ev_class_e classify(wry_pkg::wry_l2_event_t ev, wry_pkg::wry_cfg_t cfg,
                                      logic [wry_pkg::NUM_PART-1:0] fence);
    if (ev.ev_type == wry_pkg::EV_RESERVED) return CLASS_RESERVED;
    if (ev.ev_type == wry_pkg::EV_PF_UNUSED) return CLASS_FEEDBACK;
    if (!cfg.enable || !cfg.part_en[ev.part] || fence[ev.part]) return CLASS_DISABLED;
    if (!ev.ns && !cfg.secure_train) return CLASS_SECURE;
    return CLASS_ACCESS;
  endfunction

  // The event offered now, as it would be stamped
  function wry_pkg::wry_event_t stamp(wry_pkg::wry_l2_event_t ev,
                                      logic [wry_pkg::EPOCH_W-1:0] epoch);
    wry_pkg::wry_event_t e;
    e.ev    = ev;
    e.seq   = wry_pkg::SEQ_W'(accepted);
    e.epoch = epoch;
    return e;
  endfunction

  // An access offered now and accepted
  function bit new_access(bit ev_valid, wry_pkg::wry_l2_event_t ev, wry_pkg::wry_cfg_t cfg,
                          logic [wry_pkg::NUM_PART-1:0] fence);
    return ev_valid && ready && classify(ev, cfg, fence) == CLASS_ACCESS;
  endfunction

  // Outputs of the current cycle. The skid head goes first, and with the
  // buffer empty an access flows through in its handshake cycle.
  function bit out_valid(bit ev_valid, wry_pkg::wry_l2_event_t ev, wry_pkg::wry_cfg_t cfg,
                         logic [wry_pkg::NUM_PART-1:0] fence);
    return skid.size() != 0 || new_access(ev_valid, ev, cfg, fence);
  endfunction

  function wry_pkg::wry_event_t out_event(wry_pkg::wry_l2_event_t ev,
                                          logic [wry_pkg::EPOCH_W-1:0] epoch);
    if (skid.size() != 0) return skid[0];
    return stamp(ev, epoch);
  endfunction

  function logic [wry_pkg::NUM_PART-1:0] part_busy();
    logic [wry_pkg::NUM_PART-1:0] busy;
    busy = '0;
    foreach (skid[i]) busy[skid[i].ev.part] = 1'b1;
    return busy;
  endfunction

  function int in_flight();
    return skid.size();
  endfunction

  // One rising edge out of reset
  function void clock(bit ev_valid, wry_pkg::wry_l2_event_t ev, wry_pkg::wry_cfg_t cfg,
                      logic [wry_pkg::NUM_PART-1:0] fence,
                      logic [wry_pkg::EPOCH_W-1:0] epoch, bit ev_ready);
    wry_pkg::wry_pmu_evin_t pmu_next;
    bit                     fire;
    bit                     was_empty;
    bit                     full;

    pmu_next           = '0;
    pmu_next.drop_full = drop_pending;
    last_accept        = ev_valid && ready;
    fire               = out_valid(ev_valid, ev, cfg, fence) && ev_ready;
    was_empty          = skid.size() == 0;
    full               = skid.size() == SKID_DEPTH;
    last_drop          = 1'b0;

    if (last_accept) begin
      last_class = classify(ev, cfg, fence);
      last_event = stamp(ev, epoch);
    end

    // Output side and skid buffer
    if (fire && !was_empty) void'(skid.pop_front());
    if (last_accept && last_class == CLASS_ACCESS && !(fire && was_empty)) begin
      if (full && !fire) last_drop = 1'b1;
      else skid.push_back(last_event);
    end
    drop_pending = last_drop;

    // Class pulses
    if (last_accept) begin
      accepted++;
      pmu_next.accepted = 1'b1;
      case (last_class)
        CLASS_RESERVED: pmu_next.filt_reserved = 1'b1;
        CLASS_FEEDBACK: pmu_next.feedback = 1'b1;
        CLASS_DISABLED: pmu_next.filt_disabled = 1'b1;
        CLASS_SECURE:   pmu_next.filt_secure = 1'b1;
        default: ;
      endcase
    end

    pmu   = pmu_next;
    ready = 1'b1;
  endfunction

endclass
