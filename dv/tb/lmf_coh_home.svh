// Home-node model

// Coherent port pins as the bench samples them at a falling edge
typedef struct packed {
  logic                rst_n;
  logic                req_valid;
  coh_req_t            req;
  logic [NumSubch-1:0] grant;
  logic                quiesce_req;
  logic                rsp_valid;
  coh_rsp_t            rsp;
} coh_pins_t;

// A request waiting to be sent. Without a credit it is sent whether or not
// the home node holds one, so a test must leave the subchannel without
// credits first.
typedef struct {
  coh_op_e    op;
  line_addr_t line;
  line_data_t data;
  line_mask_t mask;
  bit         no_credit;
} coh_item_t;

typedef struct {
  bit              busy;
  coh_item_t       item;
  int              subch;
  bit              beyond;
  bit              dropped;
  longint unsigned sent;
  longint unsigned admitted;
} coh_tag_t;

class coh_home;
  localparam int NumTags = 1 << CohTagWidth;

  lmf_line_ref line_ref;
  virtual lmf_evt_if events;
  bit built;
  int credits_total;

  // Knobs
  int return_gap_percent = 20;
  int send_gap_percent = 0;
  int stray_returns[NumSubch];
  bit allow_return_errors = 0;
  // Requests of a subchannel take this tag and wait until it is free, -1 for any
  int fixed_tag[NumSubch] = '{default: -1};

  // Requests not yet sent, and the outputs for the next edge
  coh_item_t queue[$];
  logic req_valid;
  coh_req_t req;
  logic [NumSubch-1:0] credit_return;

  // Credit account per subchannel since the block last opened
  int credits[NumSubch];
  longint unsigned granted[NumSubch];
  longint unsigned spent[NumSubch];
  longint unsigned returned[NumSubch];
  longint unsigned answered[NumSubch];
  longint unsigned first_grant[NumSubch];
  longint unsigned grants_in_quiesce;
  longint unsigned quiesce_rise;
  longint unsigned quiesce_grant;

  // Outstanding requests by tag
  coh_tag_t tags[NumTags];
  int outstanding[NumSubch];
  int driven_tag = -1;
  int reset_tag = -1;

  // Pins at this falling edge, set by the bench top before each sample
  coh_pins_t pins;
  bit in_reset = 1;
  bit quiesce_seen;
  int resets;

  // Admission cycles of coherent entries in the pool, for the wait figures. A
  // write's tag can be reused after its WriteAck while its entry still waits.
  bit entry_coh[NumSubch][PoolEntries];
  longint unsigned entry_admitted[NumSubch][PoolEntries];

  longint unsigned requests;
  longint unsigned admissions;
  longint unsigned responses;
  longint unsigned error_responses;
  longint unsigned dropped;
  longint unsigned sent_at_first_grant[NumSubch];
  longint unsigned quiesce_cycles;
  coh_rsp_t last_rsp;
  longint unsigned worst_admit[NumSubch];
  longint unsigned worst_wait[NumSubch];
  longint unsigned worst_wait_cycle[NumSubch];
  longint unsigned wait_sum[NumSubch];
  longint unsigned wait_count[NumSubch];
  longint unsigned worst_response[NumSubch];

  function new(lmf_line_ref line_ref, virtual lmf_evt_if events, bit built, int credits_total);
    this.line_ref = line_ref;
    this.events = events;
    this.built = built;
    this.credits_total = credits_total;
    req_valid = 1'b0;
    req = '0;
    credit_return = '0;
  endfunction

  // Queue requests
  function void read(line_addr_t line);
    push(CohReadLine, line, '0, '0, 0);
  endfunction

  function void write_full(line_addr_t line, line_data_t data);
    push(CohWriteFull, line, data, '1, 0);
  endfunction

  function void write_partial(line_addr_t line, line_data_t data, line_mask_t mask);
    push(CohWritePartial, line, data, mask, 0);
  endfunction

  function void push(coh_op_e op, line_addr_t line, line_data_t data, line_mask_t mask,
                     bit no_credit);
    coh_item_t item;
    item.op = op;
    item.line = line;
    item.data = data;
    item.mask = (op == CohWriteFull) ? '1 : mask;
    item.no_credit = no_credit;
    queue.push_back(item);
  endfunction

  function int queued(int subch);
    int count = 0;
    foreach (queue[i]) if (line_ref.subch_of(queue[i].line) == subch) count++;
    return count;
  endfunction

  function bit quiet();
    return queue.size() == 0 && outstanding[0] == 0 && outstanding[1] == 0;
  endfunction

  // Every credit back with the home node and nothing in flight
  function bit holds_all_credits();
    return quiet() && credits[0] == credits_total && credits[1] == credits_total;
  endfunction

  function bit tag_free(int tag);
    return !tags[tag].busy && tag != driven_tag;
  endfunction

  // Random free tag, or -1
  function int free_tag();
    int start = $urandom_range(NumTags - 1);
    for (int i = 0; i < NumTags; i++) begin
      int tag = (start + i) % NumTags;
      if (tag_free(tag) && !(tag inside {fixed_tag})) return tag;
    end
    return -1;
  endfunction

  // First queued request that may go now, with its fixed tag free
  function int sendable();
    foreach (queue[i]) begin
      int subch = line_ref.subch_of(queue[i].line);
      if (fixed_tag[subch] >= 0 && !tag_free(fixed_tag[subch])) continue;
      if (queue[i].no_credit || credits[subch] > 0) return i;
    end
    return -1;
  endfunction

  // Outputs for the next edge, driven just after a rising edge
  function void drive();
    int index;
    int tag;
    int subch;

    req_valid = 1'b0;
    driven_tag = -1;
    credit_return = '0;
    if (in_reset) return;

    // Return a credit that the home node does not hold, outside quiesce
    if (!quiesce_seen) begin
      for (subch = 0; subch < NumSubch; subch++) begin
        if (stray_returns[subch] > 0) begin
          credit_return[subch] = 1'b1;
          stray_returns[subch]--;
        end
      end
    end

    // Give back unused credits while the block asks for them
    if (quiesce_seen) begin
      for (subch = 0; subch < NumSubch; subch++) begin
        if (credits[subch] > 0 && $urandom_range(99) >= return_gap_percent) begin
          credit_return[subch] = 1'b1;
          credits[subch]--;
          returned[subch]++;
        end
      end
      return;
    end

    // Send one request
    index = sendable();
    if (index < 0 || $urandom_range(99) < send_gap_percent) return;
    subch = line_ref.subch_of(queue[index].line);
    tag   = (fixed_tag[subch] < 0) ? free_tag() : fixed_tag[subch];
    if (tag < 0) return;
    tags[tag].item = queue[index];
    tags[tag].subch = subch;
    tags[tag].beyond = line_ref.is_beyond(queue[index].line);
    tags[tag].dropped = queue[index].no_credit;
    if (!queue[index].no_credit) begin
      credits[subch]--;
      spent[subch]++;
    end
    req.op = queue[index].op;
    req.tag = CohTagWidth'(tag);
    req.line = queue[index].line;
    req.data = queue[index].data;
    req.mask = queue[index].mask;
    req_valid = 1'b1;
    driven_tag = tag;
    queue.delete(index);
  endfunction

  // Forget every credit and request when the block is reset
  function void enter_reset();
    in_reset = 1;
    resets++;
    quiesce_seen = 0;
    reset_tag    = driven_tag;
    driven_tag   = -1;
    foreach (tags[tag]) tags[tag].busy = 0;
    foreach (credits[subch]) begin
      credits[subch] = 0;
      granted[subch] = 0;
      spent[subch] = 0;
      returned[subch] = 0;
      answered[subch] = 0;
      first_grant[subch] = 0;
      outstanding[subch] = 0;
    end
    foreach (entry_coh[subch, entry]) entry_coh[subch][entry] = 0;
  endfunction

  // Request sampled at this edge, called with the other request monitors
  function void sample_requests(longint unsigned now);
    int tag;
    int rc;
    if (pins.rst_n !== 1'b1) begin
      if (!in_reset) enter_reset();
      return;
    end
    in_reset = 0;

    // A reset too short to be seen at a falling edge can come after the
    // request of the next edge was driven. That request meets a block that
    // has just left reset and holds no credit, so it is neither counted nor
    // answered.
    if (pins.req_valid === 1'b1 && int'(pins.req.tag) == reset_tag) begin
      reset_tag = -1;
      return;
    end
    reset_tag = -1;

    if (pins.req_valid !== 1'b1) return;
    tag = int'(pins.req.tag);
    if (tag != driven_tag) begin
      error($sformatf("coherent: request with tag %0d that the home node did not drive", tag));
      return;
    end
    driven_tag = -1;
    requests++;
    tags[tag].busy = 1;
    tags[tag].sent = now;
    tags[tag].admitted = 0;
    cover_hit($sformatf("coh_req_op%0d", pins.req.op));
    if (first_grant[tags[tag].subch] + 1 == now) sent_at_first_grant[tags[tag].subch]++;

    // A request without a credit is dropped by the block and never answered
    if (tags[tag].dropped) begin
      tags[tag].busy = 0;
      dropped++;
      return;
    end
    outstanding[tags[tag].subch]++;
    rc = lmf_model_coh_req(pins.req.op, tag, longint'(pins.req.line), pins.req.data, pins.req.mask,
                           now);
    check_model(rc, $sformatf("coherent request tag %0d", tag));
  endfunction

  // Admit and pick events of coherent requests, responses, then credit grants
  function void sample_responses(longint unsigned now);
    if (pins.rst_n !== 1'b1) return;
    sample_events(now);
    if (pins.rsp_valid === 1'b1) take_response(pins.rsp, now);
    sample_grants(now);
    if (pins.quiesce_req === 1'b1 && !quiesce_seen) quiesce_rise = now;
    quiesce_seen = pins.quiesce_req === 1'b1;
    if (quiesce_seen) quiesce_cycles++;
  endfunction

  function void sample_events(longint unsigned now);
    for (int subch = 0; subch < NumSubch; subch++) begin
      admit_evt_t admit = events.admit_evt[subch];
      pick_evt_t pick = events.pick_evt[subch];
      int tag;
      if (pick.valid === 1'b1 && entry_coh[subch][pick.entry]) begin
        longint unsigned wait_cycles;
        entry_coh[subch][pick.entry] = 0;
        wait_cycles = now - entry_admitted[subch][pick.entry];
        wait_sum[subch] += wait_cycles;
        wait_count[subch]++;
        if (wait_cycles > worst_wait[subch]) begin
          worst_wait[subch] = wait_cycles;
          worst_wait_cycle[subch] = now;
        end
      end
      if (admit.valid === 1'b1 && admit.source == SourceCoh) begin
        tag = int'(admit.id);
        if (!tags[tag].busy || tags[tag].beyond) begin
          error($sformatf(
                "subch %0d: coherent admission of tag %0d, which is not waiting", subch, tag));
          continue;
        end
        tags[tag].admitted = now;
        admissions++;
        if (now - tags[tag].sent > worst_admit[subch]) worst_admit[subch] = now - tags[tag].sent;
        if (!admit.merged) begin
          entry_coh[subch][admit.entry] = 1;
          entry_admitted[subch][admit.entry] = now;
        end
      end
    end
  endfunction

  function void take_response(coh_rsp_t rsp, longint unsigned now);
    int tag = int'(rsp.tag);
    int subch;
    coh_rsp_op_e expected;
    int rc;

    rc = lmf_model_coh_rsp(rsp.op, tag, rsp.data, rsp.error, now);
    check_model(rc, $sformatf("coherent response tag %0d", tag));
    responses++;
    last_rsp = rsp;
    if (!built) begin
      error($sformatf("coherent: response with tag %0d from a build without the port", tag));
      return;
    end
    if (!tags[tag].busy) begin
      error($sformatf("coherent: response with tag %0d, which is not outstanding", tag));
      return;
    end
    expected = (tags[tag].item.op == CohReadLine) ? CohReadData : CohWriteAck;
    if (rsp.op != expected) begin
      error($sformatf(
            "coherent: tag %0d answered with %s, expected %s", tag, rsp.op.name(), expected.name()
            ));
    end
    if (rsp.error) error_responses++;
    if (rsp.error && !tags[tag].beyond && !(allow_return_errors && rsp.op == CohReadData)) begin
      error($sformatf(
            "coherent: tag %0d (line %0h) answered with the error flag", tag, tags[tag].item.line));
    end
    if (tags[tag].beyond && !rsp.error) begin
      error($sformatf("coherent: tag %0d beyond capacity answered without the error flag", tag));
    end
    subch = tags[tag].subch;
    if (now - tags[tag].sent > worst_response[subch]) worst_response[subch] = now - tags[tag].sent;
    tags[tag].busy = 0;
    outstanding[subch]--;
    answered[subch]++;
  endfunction

  // A credit comes back only for an answered request or a returned credit
  function void sample_grants(longint unsigned now);
    for (int subch = 0; subch < NumSubch; subch++) begin
      if (pins.grant[subch] !== 1'b1) continue;
      if (!built) begin
        error($sformatf("coherent: credit grant on subch %0d from a build without the port", subch
              ));
        continue;
      end
      if (granted[subch] == 0) first_grant[subch] = now;
      // A grant may still arrive in the first cycle of the quiesce request
      if (pins.quiesce_req === 1'b1 && quiesce_seen) begin
        grants_in_quiesce++;
        quiesce_grant = now;
      end
      granted[subch]++;
      credits[subch]++;
      if (granted[subch] > longint'(credits_total) + answered[subch] + returned[subch]) begin
        error($sformatf(
              "coherent: subch %0d granted %0d credits, more than %0d plus %0d answered and %0d returned",
              subch,
              granted[subch],
              credits_total,
              answered[subch],
              returned[subch]
              ));
      end
    end
  endfunction

  function void report(string label);
    for (int subch = 0; subch < NumSubch; subch++) begin
      $display(
          "%s: coherent subch %0d: %0d granted, %0d spent, %0d returned, %0d answered, %0d held",
          label, subch, granted[subch], spent[subch], returned[subch], answered[subch],
          credits[subch]);
      $display(
          "%s: coherent subch %0d: worst arrival to admit %0d, admit to pick %0d (mean %0.1f over %0d), arrival to response %0d cycles",
          label, subch, worst_admit[subch], worst_wait[subch],
          wait_count[subch] == 0 ? 0.0 : real'(wait_sum[subch]) / real'(wait_count[subch]),
          wait_count[subch], worst_response[subch]);
    end
  endfunction
endclass
