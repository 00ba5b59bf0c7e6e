// A class handle passed back through a task's output argument is lost when the call is forked
// and the argument is an automatic variable of the forking task, while a plain assignment in the
// forked block reaches that variable (Verilator 5.052, verilator --binary --timing
// dv/tests/cases/vl_fork_output_arg.sv prints 0 1, the simulator 1 1).
module vl_fork_output_arg;
  class item;
    int value;
  endclass

  task automatic produce(output item value);
    /*verilator no_inline_task*/
    #1 value = new;
    value.value = 7;
  endtask

  task automatic consume();
    /*verilator no_inline_task*/
    item direct;
    item copied;
    bit done;
    direct = null;
    copied = null;
    done = 0;
    fork
      begin
        item local_value;
        produce(direct);
        produce(local_value);
        copied = local_value;
        done = 1;
      end
    join_none
    wait (done);
    $display("%0d %0d", direct != null, copied != null);
  endtask

  initial begin
    consume();
    $finish;
  end
endmodule
