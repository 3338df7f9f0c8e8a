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

// Outcome of an MMU event at its handshake
typedef enum int {
  XHS_RESERVED,
  XHS_OFF,
  XHS_QUEUED
} xhs_class_e;

localparam int unsigned NUM_CLASSES = 5;
localparam int unsigned SKID_DEPTH = 16;
localparam int unsigned XSKID_SIZE = 8;

// Inputs of one cycle
typedef struct {
  bit                                 ev_valid;
  wry_pkg::wry_l2_event_t             ev;
  bit                                 mmu_valid;
  wry_pkg::wry_mmu_event_t            mmu;
  wry_pkg::wry_cfg_t                  cfg;
  logic [wry_pkg::NUM_PART-1:0]       fence;
  logic [wry_pkg::EPOCH_W-1:0]        epoch;
  bit                                 ev_ready;
} cycle_in_t;

class evin_model;

  bit                      ready;
  longint unsigned         numbered;
  wry_pkg::wry_event_t     skid         [$];
  wry_pkg::wry_mmu_event_t xskid        [$];
  wry_pkg::wry_pmu_evin_t  pmu;
  bit                      drop_pending;
  wry_pkg::wry_obs_mmu_t   obs;
  wry_pkg::wry_obs_mmu_t   obs_next;

  // Decisions of the current cycle, from evaluate()
  cycle_in_t               in;
  bit                      l2_accept;
  ev_class_e               l2_class;
  bit                      x_accept;
  xhs_class_e              x_hs;
  bit                      free;
  bit                      x_enter;
  bit                      x_from_port;
  wry_pkg::wry_mmu_event_t x_event;
  ev_class_e               x_class;
  bit                      x_drop;

  // Results of the last clock edge
  bit                      last_accept;
  ev_class_e               last_class;
  wry_pkg::wry_event_t     last_event;
  bit                      last_drop;
  bit                      last_x_accept;
  xhs_class_e              last_x_hs;
  bit                      last_x_enter;
  ev_class_e               last_x_class;
  bit                      last_x_drop;

  function new();
    reset();
  endfunction

  function void reset();
    ready        = 1'b0;
    numbered     = 0;
    skid.delete();
    xskid.delete();
    pmu          = '0;
    obs          = '0;
    obs_next     = '0;
    drop_pending = 1'b0;
    last_accept  = 1'b0;
    last_drop    = 1'b0;
    last_x_accept = 1'b0;
    last_x_enter = 1'b0;
    last_x_drop  = 1'b0;
  endfunction

  // ===========================================================================
  // Rules
  // ===========================================================================
  static function ev_class_e classify(wry_pkg::wry_l2_event_t ev, wry_pkg::wry_cfg_t cfg,
                                      logic [wry_pkg::NUM_PART-1:0] fence);
    if (ev.ev_type == wry_pkg::EV_RESERVED) return CLASS_RESERVED;
    if (ev.ev_type == wry_pkg::EV_PF_UNUSED) return CLASS_FEEDBACK;
    if (!cfg.enable || !cfg.part_en[ev.part] || fence[ev.part]) return CLASS_DISABLED;
    if (!ev.ns && !cfg.secure_train) return CLASS_SECURE;
    return CLASS_ACCESS;
  endfunction

  static function xhs_class_e classify_handshake(wry_pkg::wry_mmu_event_t ev,
                                                 wry_pkg::wry_cfg_t cfg);
    if (ev.ev_type == wry_pkg::EV_RESERVED) return XHS_RESERVED;
    if (!cfg.xlat_en) return XHS_OFF;
    return XHS_QUEUED;
  endfunction

  // Second classification at pipeline entry. Type 3 never gets this far.
  static function ev_class_e classify_entry(wry_pkg::wry_mmu_event_t ev, wry_pkg::wry_cfg_t cfg,
                                            logic [wry_pkg::NUM_PART-1:0] fence);
    if (ev.ev_type == wry_pkg::EV_PF_UNUSED) return CLASS_FEEDBACK;
    if (!cfg.enable || !cfg.part_en[ev.part] || fence[ev.part]) return CLASS_DISABLED;
    if (!ev.ns && !cfg.secure_train) return CLASS_SECURE;
    return CLASS_ACCESS;
  endfunction

  static function wry_pkg::wry_l2_event_t as_l2(wry_pkg::wry_mmu_event_t m);
    wry_pkg::wry_l2_event_t e;
    e.ev_type = m.ev_type;
    e.late    = m.late;
    e.line    = m.vpn;
    e.pc_hash = m.ctx;
    e.part    = m.part;
    e.ns      = m.ns;
    return e;
  endfunction

  function wry_pkg::wry_event_t stamp(wry_pkg::wry_l2_event_t ev, bit xlat);
    wry_pkg::wry_event_t e;
    e.xlat  = xlat;
    e.ev    = ev;
    e.seq   = wry_pkg::SEQ_W'(numbered);
    e.epoch = in.epoch;
    return e;
  endfunction

  // ===========================================================================
  // One cycle
  // ===========================================================================
  // Decides the cycle from the inputs. A free cycle has no L2 handshake, finds
  // the L2 skid buffer empty, and the PC table ready.
  function void evaluate(cycle_in_t i);
    in        = i;
    l2_accept = in.ev_valid && ready;
    l2_class  = classify(in.ev, in.cfg, in.fence);
    x_accept  = in.mmu_valid && ready;
    x_hs      = classify_handshake(in.mmu, in.cfg);
    free      = skid.size() == 0 && !l2_accept && in.ev_ready;

    x_enter     = 1'b0;
    x_from_port = 1'b0;
    if (free && xskid.size() != 0) begin
      x_enter = 1'b1;
      x_event = xskid[0];
    end else if (free && x_accept && x_hs == XHS_QUEUED) begin
      x_enter     = 1'b1;
      x_from_port = 1'b1;
      x_event     = in.mmu;
    end
    if (x_enter) x_class = classify_entry(x_event, in.cfg, in.fence);

    x_drop = x_accept && x_hs == XHS_QUEUED && xskid.size() == XSKID_SIZE && !x_enter;
  endfunction

  function bit out_valid();
    return skid.size() != 0 || (l2_accept && l2_class == CLASS_ACCESS) ||
        (x_enter && x_class == CLASS_ACCESS);
  endfunction

  function wry_pkg::wry_event_t out_event();
    if (skid.size() != 0) return skid[0];
    if (x_enter) return stamp(as_l2(x_event), 1'b1);
    return stamp(in.ev, 1'b0);
  endfunction

  function bit acc_valid();
    return l2_accept || x_enter;
  endfunction

  function wry_pkg::wry_ev_type_e acc_type();
    return l2_accept ? in.ev.ev_type : x_event.ev_type;
  endfunction

  function bit acc_late();
    return l2_accept ? in.ev.late : x_event.late;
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

  // One rising edge out of reset, after evaluate()
  function void clock();
    wry_pkg::wry_pmu_evin_t pmu_next;
    bit                     fire;
    bit                     was_empty;
    bit                     full;

    pmu_next           = '0;
    pmu_next.drop_full = drop_pending;
    fire               = out_valid() && in.ev_ready;
    was_empty          = skid.size() == 0;
    full               = skid.size() == SKID_DEPTH;
    last_accept        = l2_accept;
    last_drop          = 1'b0;

    if (l2_accept) begin
      last_class = l2_class;
      last_event = stamp(in.ev, 1'b0);
    end

    // L2 output side and skid buffer
    if (fire && !was_empty) void'(skid.pop_front());
    if (l2_accept && l2_class == CLASS_ACCESS && !(fire && was_empty)) begin
      if (full && !fire) last_drop = 1'b1;
      else skid.push_back(last_event);
    end
    drop_pending = last_drop;

    // Translation skid buffer
    if (x_enter && !x_from_port) void'(xskid.pop_front());
    if (x_accept && x_hs == XHS_QUEUED && !x_from_port && !x_drop) xskid.push_back(in.mmu);

    // L2 class pulses
    if (l2_accept) begin
      pmu_next.accepted = 1'b1;
      case (l2_class)
        CLASS_RESERVED: pmu_next.filt_reserved = 1'b1;
        CLASS_FEEDBACK: pmu_next.feedback = 1'b1;
        CLASS_DISABLED: pmu_next.filt_disabled = 1'b1;
        CLASS_SECURE:   pmu_next.filt_secure = 1'b1;
        default: ;
      endcase
    end

    // MMU pulses and observation
    pmu_next.x_accepted      = x_accept;
    pmu_next.x_filt_reserved = x_accept && x_hs == XHS_RESERVED;
    pmu_next.x_filt_off      = x_accept && x_hs == XHS_OFF;
    pmu_next.x_drop_full     = x_drop;
    pmu_next.x_feedback      = x_enter && x_class == CLASS_FEEDBACK;
    pmu_next.x_filt_disabled = x_enter && x_class == CLASS_DISABLED;
    pmu_next.x_filt_secure   = x_enter && x_class == CLASS_SECURE;

    obs               = obs_next;
    obs_next.filtered = x_accept && x_hs != XHS_QUEUED;
    obs_next.dropped  = x_drop;
    obs_next.entered  = x_enter;
    obs_next.seq      = wry_pkg::SEQ_W'(numbered);

    last_x_accept = x_accept;
    last_x_hs     = x_hs;
    last_x_enter  = x_enter;
    last_x_class  = x_class;
    last_x_drop   = x_drop;

    numbered = numbered + longint'(l2_accept) + longint'(x_enter);
    pmu      = pmu_next;
    ready    = 1'b1;
  endfunction

endclass
