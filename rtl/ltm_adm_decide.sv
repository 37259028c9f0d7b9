// Decision stage of admission, which holds the open packet and acts on each beat.
// A first beat is admitted and charged for the whole packet, or dropped with its event.
// Later beats of an admitted packet write cell links and the last one appends the packet.
// A packet that breaks the stream rules after admission is reversed whole and its linked
// cells leave as a partial chain.
module ltm_adm_decide
  import ltm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Beat from the threshold stage
    input  logic                     beat_valid,
    input  cell_t                    beat_cell,
    input  logic                     beat_sop,
    input  logic                     beat_eop,
    input  queue_t                   beat_queue,
    input  port_t                    beat_src_port,
    input  logic   [      PRI_W-1:0] beat_pri,
    input  logic   [      LEN_W-1:0] beat_len,
    input  logic   [PKT_CELLS_W-1:0] beat_cells,
    input  logic   [   ADM_EV_W-1:0] beat_drop_event,
    input  logic                     beat_fits,
    input  logic                     beat_lossless,
    input  logic   [PKT_CELLS_W-1:0] beat_resv,
    input  logic   [PKT_CELLS_W-1:0] beat_over,
    input  logic                     beat_headroom,
    input  logic                     beat_ecn_mark,
    input  logic                     beat_ecn_drop,
    input  logic   [       TS_W-1:0] now,
    output logic                     commit,

    // Charge of the new packet and reversal of the failed one, both on commit
    output logic                     charge_valid,
    output queue_t                   charge_queue,
    output logic   [    GROUP_W-1:0] charge_group,
    output logic   [PKT_CELLS_W-1:0] charge_resv,
    output logic   [PKT_CELLS_W-1:0] charge_over,
    output logic                     charge_headroom,
    output logic                     reverse_valid,
    output queue_t                   reverse_queue,
    output logic   [    GROUP_W-1:0] reverse_group,
    output logic   [PKT_CELLS_W-1:0] reverse_cells,
    output logic   [PKT_CELLS_W-1:0] reverse_resv,
    output logic   [PKT_CELLS_W-1:0] reverse_over,

    ltm_link_if.src    link,
    ltm_release_if.src drop_rel,
    ltm_chain_if.src   chain,

    output logic [ ADM_EV_W-1:0] event_pulse,
    // Ports with an admitted packet open here or being appended
    output logic [NUM_PORTS-1:0] busy_ports
);

  localparam int unsigned DROP_W = CELL_W + TAG_W;
  localparam int unsigned CHAIN_W = CELL_W + PKT_CELLS_W + TAG_W;

  typedef logic [PKT_CELLS_W-1:0] cells_t;

  // Open packet record
  logic               open;
  logic               admitted;
  queue_t             rec_queue;
  port_t              rec_src_port;
  logic   [PRI_W-1:0] rec_pri;
  logic   [LEN_W-1:0] rec_len;
  cells_t             rec_cells;
  cells_t             rec_beats;
  logic               rec_at_last;
  cells_t             rec_resv;
  cells_t             rec_over;
  cell_t              rec_head;
  cell_t              rec_prev;
  logic   [ TS_W-1:0] rec_timestamp;
  logic               rec_ce;

  // Beat classification
  logic               checked;
  logic               admit;
  logic               first_fail;
  logic               sop_inside;
  logic               more;
  logic               more_admitted;
  cells_t             beats_next;
  logic               last_beat;
  logic               complete;
  logic               count_fail;
  logic               no_sop;
  logic               append;
  logic               need_drop;
  logic               need_chain;

  logic               drop_ready;
  logic               chain_ready;

  assign checked = beat_sop && beat_drop_event == '0;
  assign admit = checked && beat_fits && !beat_ecn_drop;
  assign first_fail = admit && (beat_eop != (beat_cells == PKT_CELLS_W'(1'b1)));
  assign sop_inside = beat_sop && open && admitted;

  assign more = !beat_sop && open;
  assign more_admitted = more && admitted;
  assign beats_next = rec_beats + 1'b1;
  assign last_beat = rec_at_last;
  assign complete = more_admitted && beat_eop && last_beat;
  assign count_fail = more_admitted && (beat_eop != last_beat);
  assign no_sop = !beat_sop && !open;

  assign append = (admit && !first_fail && beat_eop) || complete;
  assign need_drop = (beat_sop && !admit) || first_fail || no_sop || (more && !admitted);
  assign need_chain = sop_inside || count_fail;

  assign commit = beat_valid && (drop_ready || !need_drop) && (chain_ready || !need_chain);

  // Charge and reversal
  assign charge_valid = beat_valid && admit && !first_fail;
  assign charge_queue = beat_queue;
  assign charge_group = {beat_src_port, beat_pri};
  assign charge_resv = beat_resv;
  assign charge_over = beat_over;
  assign charge_headroom = beat_headroom;

  assign reverse_valid = beat_valid && need_chain;
  assign reverse_queue = rec_queue;
  assign reverse_group = {rec_src_port, rec_pri};
  assign reverse_cells = rec_cells;
  assign reverse_resv = rec_resv;
  assign reverse_over = rec_over;

  // Open packet state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open     <= 1'b0;
      admitted <= 1'b0;
    end else if (commit) begin
      if (beat_sop) begin
        open     <= !beat_eop && !first_fail;
        admitted <= admit;
      end else if (open) begin
        open <= admitted ? !(beat_eop || last_beat) : !beat_eop;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (commit) begin
      if (beat_sop) begin
        rec_queue     <= beat_queue;
        rec_src_port  <= beat_src_port;
        rec_pri       <= beat_pri;
        rec_len       <= beat_len;
        rec_cells     <= beat_cells;
        rec_beats     <= PKT_CELLS_W'(1'b1);
        rec_at_last   <= beat_cells == PKT_CELLS_W'(2'd2);
        rec_resv      <= beat_resv;
        rec_over      <= beat_over;
        rec_head      <= beat_cell;
        rec_prev      <= beat_cell;
        rec_timestamp <= now;
        rec_ce        <= beat_ecn_mark;
      end else begin
        rec_beats   <= beats_next;
        rec_at_last <= beats_next + 1'b1 == rec_cells;
        rec_prev    <= beat_cell;
      end
    end
  end

  // Link writes and appends
  desc_t append_desc;

  always_comb begin
    append_desc = '0;
    if (beat_sop) begin
      append_desc.head       = beat_cell;
      append_desc.len        = beat_len;
      append_desc.src_port   = beat_src_port;
      append_desc.pri        = beat_pri;
      append_desc.resv_cells = beat_resv;
      append_desc.ce         = beat_ecn_mark;
      append_desc.timestamp  = now;
    end else begin
      append_desc.head       = rec_head;
      append_desc.len        = rec_len;
      append_desc.src_port   = rec_src_port;
      append_desc.pri        = rec_pri;
      append_desc.resv_cells = rec_resv;
      append_desc.ce         = rec_ce;
      append_desc.timestamp  = rec_timestamp;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link.link_valid <= 1'b0;
      link.app_valid  <= 1'b0;
    end else begin
      link.link_valid <= commit && more_admitted;
      link.app_valid  <= commit && append;
    end
  end

  always_ff @(posedge clk) begin
    if (commit) begin
      link.link_cell <= rec_prev;
      link.link_next <= beat_cell;
      link.app_queue <= beat_sop ? beat_queue : rec_queue;
      link.app_node  <= {1'b0, append_desc.head};
      link.app_desc  <= append_desc;
    end
  end

  // Uncharged releases of dropped beats
  tag_t drop_tag;
  logic drop_out_valid;
  logic [DROP_W-1:0] drop_out_data;

  always_comb begin
    drop_tag = '0;
    if (beat_sop) begin
      drop_tag.src_port = beat_src_port;
      drop_tag.pri      = beat_pri;
    end else if (open) begin
      drop_tag.src_port = rec_src_port;
      drop_tag.pri      = rec_pri;
    end
  end

  ltm_skid #(
      .WIDTH(DROP_W)
  ) u_drop_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (commit && need_drop),
      .in_ready (drop_ready),
      .in_data  ({beat_cell, drop_tag}),
      .out_valid(drop_out_valid),
      .out_ready(drop_rel.ready),
      .out_data (drop_out_data)
  );

  assign drop_rel.valid = drop_out_valid;
  assign {drop_rel.ptr, drop_rel.tag} = drop_out_data;
  assign drop_rel.charged = 1'b0;

  // Partial chains of failed packets, the failing beat's own cell included when linked
  tag_t chain_tag;
  cells_t chain_cells;
  logic chain_out_valid;
  logic [CHAIN_W-1:0] chain_out_data;

  always_comb begin
    chain_tag = '0;
    chain_tag.src_port = rec_src_port;
    chain_tag.pri = rec_pri;
  end

  assign chain_cells = count_fail ? beats_next : rec_beats;

  ltm_skid #(
      .WIDTH(CHAIN_W)
  ) u_chain_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (commit && need_chain),
      .in_ready (chain_ready),
      .in_data  ({rec_head, chain_cells, chain_tag}),
      .out_valid(chain_out_valid),
      .out_ready(chain.ready),
      .out_data (chain_out_data)
  );

  assign chain.valid = chain_out_valid;
  assign {chain.head, chain.cells, chain.tag} = chain_out_data;

  // Events, one bit per cause
  logic [ADM_EV_W-1:0] event_next;

  always_comb begin
    event_next = beat_sop ? beat_drop_event : '0;
    event_next[EV_ADMIT] = admit;
    event_next[EV_THRESHOLD] = checked && !beat_fits && !beat_lossless;
    event_next[EV_LOSSLESS] = checked && !beat_fits && beat_lossless;
    event_next[EV_ECN_DROP] = checked && beat_fits && beat_ecn_drop;
    event_next[EV_ECN_MARK] = admit && beat_ecn_mark;
    event_next[EV_SOP_INSIDE] = sop_inside;
    event_next[EV_CELL_COUNT] = first_fail || count_fail;
    event_next[EV_NO_SOP] = no_sop;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_pulse <= '0;
    end else begin
      event_pulse <= commit ? event_next : '0;
    end
  end

  // Busy ports for the idle report
  always_comb begin
    busy_ports = '0;
    if (open && admitted) begin
      busy_ports[port_of_queue(rec_queue)] = 1'b1;
    end
    if (link.app_valid) begin
      busy_ports[port_of_queue(link.app_queue)] = 1'b1;
    end
  end

endmodule
