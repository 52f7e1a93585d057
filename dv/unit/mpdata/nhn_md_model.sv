// Metadata subsystem stand-in for one client port

module nhn_md_model
  import nhn_pkg::*;
  import nhn_mp_pkg::*;
  import nhn_mp_tb_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,
    input  logic    md_req_valid_i,
    input  md_req_t md_req_i,
    output logic    md_req_ready_o,
    output logic    md_rsp_valid_o,
    output md_rsp_t md_rsp_o
);

  localparam int unsigned NumSerTagsTb = 1 << MdTagW;

  typedef struct {
    md_req_t         req;
    longint unsigned due;
  } job_t;

  // Knobs
  int unsigned     p_ready = 80;
  int unsigned     latency_min = 2;
  int unsigned     latency_max = 12;

  // Contents, faults and counts
  line_data_t      lines            [   md_line_t];
  bit              fail_line        [   md_line_t];
  job_t            jobs             [           $];
  bit              tag_busy         [NumSerTagsTb];
  longint unsigned cycle;
  int unsigned     errors;
  int unsigned     op_count         [           8];
  int unsigned     in_flight_max;

  function automatic line_data_t get(md_line_t line);
    if (!lines.exists(line)) lines[line] = '0;
    return lines[line];
  endfunction

  function automatic void error(string msg);
    errors++;
    $display("ERROR at cycle %0d: metadata model: %s", cycle, msg);
  endfunction

  // Carry out one operation when it completes, in order per line
  function automatic md_rsp_t execute(md_req_t req);
    md_rsp_t    rsp;
    line_data_t data;
    minor_t     minor;
    rsp = '0;
    rsp.tag = req.tag;
    data = get(req.line);
    if (fail_line.exists(req.line) && fail_line[req.line]) begin
      rsp.fail = 1'b1;
      rsp.data = data;
      return rsp;
    end
    case (req.op)
      MdOpRead: ;
      MdOpIncrMinor: begin
        if (req.line < MdLeafBase || req.line >= MdLmacBase)
          error($sformatf("increment of line %h outside the leaves", req.line));
        minor = leaf_minor(data, req.idx);
        if (minor == MinorMax) begin
          rsp.overflow = 1'b1;
        end else begin
          data[MajorW+MinorW*req.idx+:MinorW] = minor + 1'b1;
        end
      end
      MdOpSetKeyId: begin
        if (req.line < MdKidBase || req.line >= MdNodeBase[1])
          error($sformatf("key ID update of line %h outside the key ID lines", req.line));
        data[KeyIdW*req.idx+:KeyIdW] = keyid_t'(req.value);
      end
      MdOpSetWord: begin
        if (req.line >= MdLeafBase)
          error($sformatf("word write of line %h outside the MAC lines", req.line));
        if (req.idx >= MdWordsPerLine) error($sformatf("word index %0d", req.idx));
        data[MdWordBits*req.idx[MdWordW-1:0]+:MdWordBits] = req.value;
      end
      MdOpRekeyLeaf: begin
        if (req.line < MdLeafBase || req.line >= MdLmacBase)
          error($sformatf("rekey of line %h outside the leaves", req.line));
        data[MajorW-1:0] = leaf_major(data) + 1'b1;
        for (int i = 0; i < LinesPerPage; i++) begin
          if (leaf_minor(data, page_line_t'(i)) != '0) data[MajorW+MinorW*i+:MinorW] = minor_t'(1);
        end
      end
      default:  error($sformatf("operation %0d from the serializer", req.op));
    endcase
    lines[req.line] = data;
    rsp.data = data;
    return rsp;
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      md_req_ready_o <= 1'b0;
      md_rsp_valid_o <= 1'b0;
      md_rsp_o       <= '0;
      jobs.delete();
      foreach (tag_busy[t]) tag_busy[t] = 0;
      cycle = 0;
    end else begin
      cycle++;
      if (md_req_valid_i && md_req_ready_o) begin
        job_t job;
        if (tag_busy[md_req_i.tag]) error($sformatf("tag %0d used twice", md_req_i.tag));
        tag_busy[md_req_i.tag] = 1;
        job.req = md_req_i;
        job.due = cycle + $urandom_range(latency_max, latency_min);
        jobs.push_back(job);
        op_count[md_req_i.op]++;
        if (jobs.size() > in_flight_max) in_flight_max = jobs.size();
      end
      md_req_ready_o <= $urandom_range(99) < p_ready;

      // Answer the oldest due operation whose line has nothing older pending.
      // An increment also waits for an older key ID update of its page.
      begin
        int pick;
        pick = -1;
        for (int i = 0; i < jobs.size() && pick < 0; i++) begin
          bit       older;
          md_line_t kid_line;
          older = 0;
          kid_line = jobs[i].req.line - MdLeafBase + MdKidBase;
          for (int k = 0; k < i; k++) begin
            if (jobs[k].req.line == jobs[i].req.line) older = 1;
            if (jobs[i].req.op == MdOpIncrMinor && jobs[k].req.op == MdOpSetKeyId &&
                jobs[k].req.line == kid_line)
              older = 1;
          end
          if (jobs[i].due <= cycle && !older) pick = i;
        end
        if (pick >= 0) begin
          md_rsp_valid_o <= 1'b1;
          md_rsp_o <= execute(jobs[pick].req);
          tag_busy[jobs[pick].req.tag] = 0;
          jobs.delete(pick);
        end else begin
          md_rsp_valid_o <= 1'b0;
        end
      end
    end
  end

endmodule
