// Admission, first-read and record-write tests

  class tb_admit_tests extends tb_level_tests;

    function new(virtual tkn_tb_if bus, int soft_build, int rlt_build, int address_width,
                 string code_file);
      super.new(bus, soft_build, rlt_build, address_width, code_file);
    endfunction

    task run(string name);
      case (name)
        default: super.run(name);
      endcase
    endtask
  endclass
