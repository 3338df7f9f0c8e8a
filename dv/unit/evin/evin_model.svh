// =============================================================================
// evin_model.svh : reference model of the event intake
// =============================================================================

typedef enum int {
  CLASS_RESERVED,
  CLASS_FEEDBACK,
  CLASS_DISABLED,
  CLASS_SECURE,
  CLASS_SAMPLED,
  CLASS_ACCESS
} ev_class_e;

localparam int unsigned NUM_CLASSES = 6;
localparam int unsigned SKID_DEPTH = 16;

class evin_model;

  bit                     ready;
  longint unsigned        accepted;
  bit                     stage_valid;
  wry_pkg::wry_event_t    stage;
  wry_pkg::wry_event_t    skid         [$];
  wry_pkg::wry_pmu_evin_t pmu;

  // Results of the last clock edge
  bit                     last_accept;
  ev_class_e              last_class;
  wry_pkg::wry_event_t    last_event;
  bit                     last_drop;

  function new();
    reset();
  endfunction

  function void reset();
    ready       = 1'b0;
    accepted    = 0;
    stage_valid = 1'b0;
    stage       = '0;
    skid.delete();
    pmu         = '0;
    last_accept = 1'b0;
    last_drop   = 1'b0;
  endfunction

  static function ev_class_e classify(wry_pkg::wry_l2_event_t ev, wry_pkg::wry_cfg_t cfg,
                                      logic [wry_pkg::NUM_PART-1:0] fence, bit skip);
    if (ev.ev_type == wry_pkg::EV_RESERVED) return CLASS_RESERVED;
    if (ev.ev_type == wry_pkg::EV_PF_UNUSED) return CLASS_FEEDBACK;
    if (!cfg.enable || !cfg.part_en[ev.part] || fence[ev.part]) return CLASS_DISABLED;
    if (!ev.ns && !cfg.secure_train) return CLASS_SECURE;
    if (skip) return CLASS_SAMPLED;
    return CLASS_ACCESS;
  endfunction

  // Outputs of the current cycle
  function bit out_valid();
    return stage_valid || skid.size() != 0;
  endfunction

  function wry_pkg::wry_event_t out_event();
    if (skid.size() != 0) return skid[0];
    return stage;
  endfunction

  function logic [wry_pkg::NUM_PART-1:0] part_busy();
    logic [wry_pkg::NUM_PART-1:0] busy;
    busy = '0;
    if (stage_valid) busy[stage.ev.part] = 1'b1;
    foreach (skid[i]) busy[skid[i].ev.part] = 1'b1;
    return busy;
  endfunction

  function int in_flight();
    return skid.size() + int'(stage_valid);
  endfunction

  // Number of the next accepted event, as the sampling rule counts it
  function longint unsigned next_number();
    return accepted;
  endfunction

  // One rising edge out of reset
  function void clock(bit ev_valid, wry_pkg::wry_l2_event_t ev, wry_pkg::wry_cfg_t cfg,
                      logic [wry_pkg::NUM_PART-1:0] fence, bit skip,
                      logic [wry_pkg::EPOCH_W-1:0] epoch, bit ev_ready);
    wry_pkg::wry_pmu_evin_t pmu_next;
    bit                     full;
    bit                     fire;

    pmu_next    = '0;
    last_accept = ev_valid && ready;
    fire        = out_valid() && ev_ready;
    last_drop   = 1'b0;

    // Output side and skid buffer
    full = skid.size() == SKID_DEPTH;
    if (fire) begin
      if (skid.size() != 0) void'(skid.pop_front());
      else stage_valid = 1'b0;
    end
    if (stage_valid) begin
      if (full && !fire) begin
        last_drop          = 1'b1;
        pmu_next.drop_full = 1'b1;
      end else begin
        skid.push_back(stage);
      end
    end
    stage_valid = 1'b0;

    // Intake and classification
    if (last_accept) begin
      last_class       = classify(ev, cfg, fence, skip);
      last_event.ev    = ev;
      last_event.seq   = wry_pkg::SEQ_W'(accepted);
      last_event.epoch = epoch;
      accepted++;
      pmu_next.accepted = 1'b1;
      case (last_class)
        CLASS_RESERVED: pmu_next.filt_reserved = 1'b1;
        CLASS_FEEDBACK: pmu_next.feedback = 1'b1;
        CLASS_DISABLED: pmu_next.filt_disabled = 1'b1;
        CLASS_SECURE:   pmu_next.filt_secure = 1'b1;
        CLASS_SAMPLED:  pmu_next.filt_sampled = 1'b1;
        default: begin
          stage_valid = 1'b1;
          stage       = last_event;
        end
      endcase
    end

    pmu   = pmu_next;
    ready = 1'b1;
  endfunction

endclass
