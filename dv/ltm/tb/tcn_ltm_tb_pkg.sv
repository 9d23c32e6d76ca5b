package tcn_ltm_tb_pkg;

  import tcn_tb_pkg::*;

  // register offsets and fields
  localparam int unsigned RegId = 'h000;
  localparam int unsigned RegVersion = 'h004;
  localparam int unsigned RegCtrl = 'h008;
  localparam int unsigned RegStatus = 'h00c;
  localparam int unsigned RegIrqStatus = 'h010;
  localparam int unsigned RegIrqEnable = 'h014;
  localparam int unsigned RegPushResult = 'h018;
  localparam int unsigned RegJobsDone = 'h01c;
  localparam int unsigned RegLastDone = 'h020;
  localparam int unsigned RegAxiErrors = 'h02c;
  localparam int unsigned RegErrInfo = 'h030;
  localparam int unsigned RegErrAddrLo = 'h034;
  localparam int unsigned RegErrAddrHi = 'h038;
  localparam int unsigned RegProtoErrors = 'h03c;
  localparam int unsigned RegDescJobId = 'h108;

  localparam int unsigned CtrlPush = 32'h1;
  localparam int unsigned CtrlAbort = 32'h2;
  localparam int unsigned StatusDraining = 32'h2000;
  localparam int unsigned IrqAxiError = 32'h2;
  localparam int unsigned IrqProtocolError = 32'h10;

  localparam int unsigned IdValue = 32'h5443_4e4c;
  localparam int unsigned PushMaxWait = 16;

  // a code of 7 marks an access that never happens
  localparam int unsigned NoAccess = 7;

  // a buffer of a job with the ERR_INFO codes of its first read and first write
  typedef struct {
    longint unsigned base;
    longint unsigned bytes;
    int unsigned job_id;
    int unsigned read_pass;
    int unsigned read_source;
    int unsigned write_pass;
    int unsigned write_source;
  } plane_rule_t;

  typedef struct {
    string name;
    longint unsigned base;
    longint unsigned bytes;
  } byte_dump_t;

  function automatic bit is_file_name(string name);
    if (name.len() == 0) return 1'b0;
    foreach (name[i]) begin
      if (!(name[i] inside {["a" : "z"], ["A" : "Z"], ["0" : "9"], "_"})) return 1'b0;
    end
    return 1'b1;
  endfunction

  // verilator lint_off DECLFILENAME
  class ltm_case_config extends case_config;
    plane_rule_t planes[$];
    byte_dump_t byte_dumps[$];

    virtual function bit parse_block_line(string key, string line, string location);
      string name;
      longint unsigned first;
      longint unsigned second;
      longint unsigned third;
      longint unsigned fourth;
      longint unsigned fifth;
      longint unsigned sixth;
      longint unsigned seventh;

      case (key)
        "plane": begin
          plane_rule_t rule;
          if ($sscanf(
                  line,
                  "%s %d %d %d %d %d %d %d",
                  key,
                  first,
                  second,
                  third,
                  fourth,
                  fifth,
                  sixth,
                  seventh
              ) != 8 || fourth > 7 || fifth > 7 || sixth > 7 || seventh > 7) begin
            problems.push_back($sformatf("%s: bad plane line '%s'", location, line));
            return 1'b1;
          end
          rule.base = first;
          rule.bytes = second;
          rule.job_id = int'(third);
          rule.read_pass = int'(fourth);
          rule.read_source = int'(fifth);
          rule.write_pass = int'(sixth);
          rule.write_source = int'(seventh);
          planes.push_back(rule);
          return 1'b1;
        end

        "dump": begin
          byte_dump_t rule;
          if ($sscanf(
                  line, "%s %s %d %d", key, name, first, second
              ) != 4 || !is_file_name(
                  name
              )) begin
            problems.push_back($sformatf("%s: bad dump line '%s'", location, line));
            return 1'b1;
          end
          rule.name  = name;
          rule.base  = first;
          rule.bytes = second;
          byte_dumps.push_back(rule);
          return 1'b1;
        end

        default: return 1'b0;
      endcase
    endfunction
  endclass
  // verilator lint_on DECLFILENAME

endpackage
